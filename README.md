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

- Per-sub-ADC offset and gain trims, per-sub-ADC statistics and a whole-word loss-of-signal statistic.
- Block-parallel FFE with 4 pre-cursor taps, 8-bit coefficients and two banks swapped at a word boundary, and a one-tap speculative decision-feedback slicer resolved by a parallel prefix.
- Baud-rate Mueller-Muller clock recovery on the slicer error against the two-tap target, a second-order loop with a +-300 ppm integrator and anti-windup, one code step per cycle, a rotational detector that steps the integrator and fails phase lock while the phase turns against the data, a magnitude term that fails phase lock when the phase leaves the eye, and phase and eye lock flags.
- Feed-forward timing correction ahead of the detector: a block phase from the slicer error, smoothed over 160 symbols on either side, and a first-order correction whose slope is formed from the slicer decisions with seven adapted slope taps, with no per-symbol multiplier, in 6 (large) or 7 (small) cycles.
- Four-state sequence detector in 10 (5) sliding blocks of 16 symbols with 8-symbol warm-up and look-ahead, two-step look-ahead ACS and a 4-bit reliability per bit.
- Gray demapping and the optional 1/(1+D) mod 4 precoding inverse.
- Codeword alignment from syndromes with two coset patterns: lock after 32 clean codewords, loss after 8 uncorrectable in 64 or after 64 codewords without a zero syndrome.
- Shortened BCH(160,144) t=2 decoder in closed form with Chase-II over the three least reliable bits.
- Decimated sign-sign LMS adaptation of the FFE taps, the detector estimates, the four levels, the sub-ADC trims and the timing correction's slope taps, with freeze and step-size controls, a start set and ownership rules.
- Start-up and recovery sequencer with manual and automatic modes, step timeouts, restarts on loss of signal, phase, eye or codeword lock, and restart counters.
- Monitors: level histograms, a slicer-versus-detector count, FEC counters and a PRBS7/15/31 checker on the payload.
- APB4 registers with shadow copies, and a C header in `sw/`.

## Release 1.0

Release 1.0 has every feature above in RTL in both builds. The lane brings
itself up from reset in automatic mode at zero frequency offset on every
channel, with and without the target 3 jitter. At a small positive offset on
the 0.3 channel, and at line offsets on channels with an uncancelled first
pre-cursor of 0.08, automatic bring-up still fails in some runs, and on those
channels some manual acquisitions lock after more than 4,000 cycles. No hang
is known, and no valid codeword has been seen wrong without a flag. The
sign-off checks below were run on the final RTL of this release. Targets 2
and 3 are missed as the table shows, and every missed target and failing test
is under Known issues.

| Target | Large build | Small build |
| --- | --- | --- |
| 1. Latency of exactly 48 cycles | met | met |
| 2. CDR lock at +-300 ppm within 4,000 cycles | missed (tracking limit +-97.7 ppm; inside it the lane-model grid meets the requirement in 216 of 216 runs and the RTL grids in 168 of 168, and on the pre-cursor channels 2 of 76 RTL manual acquisitions, 2 of 228 acquisition pairs and 3 of 18 automatic bring-ups miss, Known issues) | missed (+-195 ppm; inside it 208 of 216 lane-model grid runs and 163 of 168 RTL grid runs meet it, and on the pre-cursor channels 5 of 76 RTL manual acquisitions, 29 of 228 acquisition pairs and 3 of 18 automatic bring-ups miss; every miss of a manual acquisition is a lock after 4,096 to 5,632 cycles or a drop of lock, none with the phase a UI from where lock was set) |
| 3. Jitter SER at most twice the jitter-free SER | met on 0.3 and 0.5; on 0.7 met in automatic mode (1.24) and missed at the reset configuration (3.78) | met on 0.3 and 0.5; missed on 0.7 (2.74 in automatic mode, 5.03 at the reset configuration) |
| 4. Detector SER at most 1.25 times ML | met (1.01, 0.98, 1.20) | met (1.04, 0.99, 1.20) |

| Sign-off check | Result |
| --- | --- |
| `make lint`, `make elab` | Pass in `.ci/run` on both builds |
| `make test` | Every CI test passes in both builds, and the known failures are reported without failing the run |
| `make coverage` | 98.9 % of lines and 96.9 % of branches, every unit at least 90 %, every cover point hit or excluded with its reason |
| `make formal` | 17 SymbiYosys tasks pass |
| `make mutants` | 53 faults: 43 caught, 8 proved equivalent, 1 waived, 1 known survivor (`m15`, Known issues) |
| `make synth`, `make synth-small` | Both whole builds of the final RTL have no negative slack at 3,012 ps, and one unit (`u_target`) leaves less than 300 ps for wires (Known issues) |
| `make pnr` | 16 of 16 units pass at WC and BC with every net routed and no router violation, and their routed netlists leave reset from X in Icarus. `cdr_slice` was laid out again on this release's final RTL (`make -f syn/Makefile pnr-cdr_slice` and `pnr-netlist-cdr_slice`, 26,062 cells, +612 ps at WC), `adapt_slice` and `seq` on its earlier RTL, whose logic in those units is unchanged, and the RTL of the other thirteen units has not changed in its logic since their runs. No ECO or metal-change script belongs to any layout |
| `make netlist-check` | Every step passes on the `make synth-small` netlist of the final RTL: `cells`, `icarus` (every output known after reset from X, 11.6 GB with `NETLIST_MEMORY_KB=14000000`) and `verilator` (`chain_latency_plain` on the netlist matches the lane model) |

## Running

```
make lint elab test coverage formal mutants   # what CI runs (.ci/run)
make test-long                # adds the long measurements
make mutants-prove            # eqy proofs of the fault-table rows
make synth                    # whole large build on ASAP7, hierarchy kept
make synth-small              # whole small build, the same way
make synth-units              # unit synthesis on ASAP7
make pnr                      # layout of the small build, unit by unit
make netlist-check NETLIST=<file>  # a small-build netlist: reset from X in Icarus, one top test in Verilator
```

`make venv` creates `.venv` with the packages of `dv/requirements.txt`
(cocotb 2.1, cocotbext-apb, NumPy, SciPy, galois, pytest). Verilator 5, slang,
Yosys, eqy, SymbiYosys with yices and bitwuzla, and Verible must be on the
path, and `make synth` and `make pnr` need the OpenROAD flow scripts
(`FLOW_HOME`). `make test` builds each model once with coverage
(`COVERAGE=0` builds plain models), and `make coverage` reads the files its
tests leave. The test list, with the set and builds of each test, is in
`doc/verification.rst`.

`make pnr` lays out the small build unit by unit from one config and SDC.
`seq`, `regs`, `demap`, `target`, `skew`, `mon` and `cwlock` are laid out
whole. The units over 40,000 cells are laid out at reduced sizes that keep
their longest paths: one equalizer output symbol with the full slicer
(`ffe_slice`), one detector pair unit and one stage (`mlsd_pair`,
`mlsd_stage`), a decoder lane with all three test bits, the whole
least-reliable-bit tree and the eight-way pick, whose locator, position match
and error search are built for two of its eight test patterns (`chase`), the
slicer error at 40 symbols, one timing-correction block (`tc_slice`), the clock recovery
with 20 kept symbols (`cdr_slice`), the sample capture with one symbol per
sub-ADC (`adc_cap_slice`) and the adaptation unit with the bank write of
five taps (`adapt_slice`). `doc/synthesis.rst` gives the sizes and results.
The decoder lane passes `make -f syn/Makefile pnr-chase` with 33,847 cells
after synthesis and +876 ps of setup slack at WC. The decoder lane at the
product size (74,707 cells in `make -f syn/Makefile synth-chase`) is
synthesized and timed but not laid out.

## Measured results

Figures of this release unless a row says otherwise. "CI" is `make test`,
"long" is `make test-long`. The CI figures and the lane-model studies are of
the final RTL. These long tests ran on the final RTL without its last change
(a window sum of 0 leaves the magnitude floor empty, which acts only on a
lock window without any inner-level error): `acq_manual_precursor_long`, `acq_manual_precursor_pairs_long`,
`acq_slow_slip_long`, `acq_auto_precursor_long`, `cdr_acquire_grid`,
`cdr_target2_300ppm`, `cdr_lock_range_long`, `cdr_lock_all_channels_long`,
`cdr_jitter_lock_long`, `cdr_beyond_limit_long` (small), `seq_short_drop`
(large), `seq_loss_of_signal_long` and `seq_jitter_bring_up_long` (small).
The other long figures are of earlier RTL of this release, before its
clock-recovery changes, and were not repeated. The runs behind each figure
are in `doc/verification.rst` and `doc/synthesis.rst`.

| Target or check | Large build | Small build | Measured by |
| --- | --- | --- | --- |
| 1. Latency 48 cycles | 16 offsets in CI, all 640 cases (160 offsets, four decoder modes), through re-lock and data-path reset | the same | CI `top:latency_all_offsets`, `relock_latency`, long `latency_all_offsets_long` |
| 2. CDR lock within 4,000 cycles, lane-model grid to 0.9 of the slew limit (216 runs per build) | 216 met, latest lock 3,839 cycles, no slip | 208 met, latest 4,351, no slip, 2 late and 6 drops of lock | `python -m dv.studies.cdr_acq_study` (`doc/cdr_lock_range.rst`) |
| 2. CDR lock within 4,000 cycles, RTL grids (0, +-0.3, +-0.6, +-0.9 of the slew limit, 8 phases, 3 channels, 168 runs per build) | 168 met, no slip | 163 met, no slip, 5 drops of lock | long `top:cdr_acquire_grid_post0*_long` and their single-run tests |
| 2. Lock from every start on the 0.5 channel, 0.25 to 0.92 of the slew limit | every start locks and holds (`cdr_lock_all_channels_long` passes as well) | the same | long `top:cdr_lock_range_long`, `cdr_lock_all_channels_long` |
| 2. CDR lock within 4,000 cycles from the reset configuration on a channel with a 0.08 first pre-cursor (76 runs to +-0.9 of the slew limit, four phases; 228 pairs of acquisitions with 40 payload seeds at each offset from +0.3 to +0.7) | 74 of 76 lock in time and hold (1 late lock after 4,096 cycles, 1 drop of lock); 226 of 228 pairs (2 late locks, after 4,352 and 4,608 cycles); no lock stands with the phase a UI from where it was set | 71 of 76 (3 late locks after 4,352 to 4,864 cycles, 2 drops of lock); 199 of 228 pairs (29 late locks, after 4,096 to 5,632 cycles); no lock stands with the phase a UI from where it was set; CI `acq_manual_precursor_pair` locks after 4,352 cycles | CI `top:acq_manual_precursor`, `acq_manual_precursor_pair`, `acq_manual_precursor_from_reset`, `acq_manual_precursor_relock`, long `acq_manual_precursor_long`, `acq_manual_precursor_pairs_long` |
| 2. Lock past the slew limit and at +-300 ppm | never locked in 200,000 cycles per case on the RTL, valid never rose (25 slips at 1.001 of the limit, 6,494 at +-300 ppm) | the same (26 to 28 slips at 1.001 of the limit, 1,696 at +-300 ppm) | long `top:cdr_beyond_limit_long`, `cdr_beyond_limit_valid_long`, CI `top:cdr_beyond_limit` |
| Automatic bring-up, lane model, 30 seeds per channel and build | with the target 3 jitter 172 of 180 runs clean (5 `CW_LOSS` on the large build's 0.7 channel, 1 `PHASE_LOSS` after valid data on the large build's 0.3 channel, 2 `LOCK_TIMEOUT` on the small build's 0.3 channel), and 4 small-build runs turned 2.9 to 4.1 UI in the equalizer and estimate steps with phase lock held; without it 179 of 180 clean (1 `CW_LOSS` on the large build's 0.7 channel) | | `python -m dv.studies.bring_up_study` (`doc/jitter_study.rst`) |
| Automatic bring-up under the target 3 jitter, RTL, seed 570 on the 0.7 channel (CI) and 5 seeds per channel (long) | CI passes; the long run was not made on the final clock recovery | 12 of 16 pass: CI seed 570 has 32 of 2,411 wrong and flagged (limit 1 %), and on the 0.3 channel 2 long runs exceed 1 % and 1 moves 3.25 UI after CDR acquire with phase lock held (limit 2 UI) and needs a second lock step; every run reaches valid data | CI `top:seq_jitter_bring_up`, long `seq_jitter_bring_up_long` |
| 3. Ratio at the reset configuration (slope taps at their start values), channels 0.3, 0.5, 0.7 | 1.23, 1.34, 3.78 (3.45 to 4.11) | 1.30, 1.47, 5.03 (4.65 to 5.40) | long `top:timing_target3_long`, `timing_target3_post07_long` |
| 3. Ratio in automatic mode (slope taps adapted), channels 0.3, 0.5, 0.7 | 1.23, 1.20, 1.24 (0.99 to 1.48) | 1.29, 1.28, 2.74 (2.20 to 3.29) | long `top:timing_target3_auto_long`, `timing_target3_auto_post07_long` |
| 4. Ratio to ML, channels 0.3, 0.5, 0.7 (2e6 symbols) | 1.01, 0.98, 1.20 | 1.04, 0.99, 1.20 | long `mlsd:target4_channel_*` |
| Valid data from reset, automatic mode (bound 25,095) | 10,047 to 10,160 cycles after `AUTO` on the three channels, no restart | 10,088 to 10,313, no restart | long `top:seq_converge_reset_long`, CI `seq_converge_reset` |
| Valid data from random coefficients | 10,043 to 10,133 cycles, no restart | 10,080 to 10,259, no restart | CI `top:seq_converge_random`, long `seq_converge_random_long` |
| Valid again after 3,000 cycles without signal | 8,946 to 8,973 cycles | 9,103 to 9,147 | long `top:seq_loss_of_signal_long` |
| Lock steps timed out at a 1e-3 error rate (p = 0.150) | 15 of 215 (SER 7.2e-4) | 4 of 204 (SER 6.5e-4) | long `top:seq_reacquire_statistics_long` |
| Double errors, 12,720 pairs | every codeword exact | every codeword exact | CI `chase:double_errors_*`, `top:double_error_sweep_top` |
| Invariants: no corrected codeword with a nonzero syndrome, one code step per cycle at most | assertions hold in every test, and the slew is proved | the same | CI (`avr_chase`, `avr_rxdsp` assertions), `make formal` (`cdr_slew`) |
| Line and branch coverage | 98.9 % and 96.9 %, both builds merged | | `make coverage` |
| Whole build, cells and least slack at 3,012 ps | 6,318,214 cells, +226 ps | 2,734,562 cells, +226 ps | `make synth`, `make synth-small` |
| Timing correction alone (limits 400,000 cells, +300 ps) | 350,779 cells, +668 ps | 188,600 cells, +626 ps | `make -f syn/Makefile synth-timing_corr` |
| Layout, least WC setup slack of the passing units | | +75 ps (`target`) | `make pnr` |
| `.ci/run`, wall and CPU time | 35 min and 122.5 CPU min on 8 cores, beside two long simulations (this release's final code; later commits change documents and known-failure text only); no two-core run of this release | | `.ci/run` |

## Known issues

| Issue | Reason | Failing tests, or measured by |
| --- | --- | --- |
| Target 2 missed in both builds | One interpolator step per cycle limits tracking to +-97.7 ppm (large) and +-195 ppm (small) | `top:cdr_target2_300ppm` (both builds) |
| Target 3 missed on the 0.7 channel: 2.74 (small) in automatic mode, and 3.78 (large) and 5.03 (small) at the reset configuration | The slicer's wrong decisions at the next symbol sit next to the symbols the detector finds hard and pull the corrected sample toward the wrong sequence. In the lane model the slope meets the target only with true decisions (1.20 large, 1.24 small), no span of 3 to 13 taps meets it (best 3.40, 4.47), no correction linear in the samples meets it even with the true phase (2.11, 2.30), soft look-ahead decisions reach 3.05 and 3.98, and even the exact correction of the wrong decisions gives 2.03 and 2.45 (`doc/jitter_study.rst`, Soft look-ahead decisions). In automatic mode the large build meets it (1.24, 0.99 to 1.48) | `top:timing_target3_post07_long` (both), `top:timing_target3_auto_post07_long` (small), `python -m dv.studies.slope_study`, `python -m dv.studies.soft_slope_study` |
| Inside the tracking limit the lane-model acquisition grid misses in 8 of 216 runs of the small build: two lock after 4,095 and 4,351 cycles, and six drop phase lock once after setting it, without a slip | Lock waits for the second rotation span, for a span without rotation after the last frequency step and for a balanced detector. The phase still settling toward the eye centre when Rt clears adds a span sum above `ROT_DEAD`, and a start at the eye's edge at zero offset passes the lock tests until the phase falls to the centre (`doc/cdr_lock_range.rst`) | `python -m dv.studies.cdr_acq_study` |
| The RTL acquisition grids (0, +-0.3, +-0.6 and +-0.9 of the slew limit, 8 phases, 3 channels) miss in 5 of 168 runs of the small build, and the large build meets all 168. Each of the five drops phase lock once after setting it and sets it again 749 cycles later, without a slip: run 24 of the 0.5 grid (0 ppm from -0.5 UI) at cycle 1,556, and two runs at -0.6 of the limit on the 0.3 channel and two at -0.9 on the 0.7 channel at cycle 2,580. Every run locks within 3,841 cycles | Drops of the same kind occur in the lane-model grid (`doc/cdr_lock_range.rst`); not analysed on the RTL | `top:cdr_acquire_grid_post05_run24_long`, `cdr_acquire_grid_post03_long`, `cdr_acquire_grid_post07_long` (small) |
| Past the slew limit the code steps against the offset for about 1,100 cycles after the loop starts (80 steps large, 44 small, at 1.5 times the limit), where the test allows none | The first frequency step comes after the second rotation span, and until then the proportional path moves the code both ways. The test's rule is not one that `doc/cdr.rst` states | `top:cdr_past_slew_limit` (both builds) |
| A false frequency held with no offset on the line keeps phase lock for 253 cycles (1.83 UI large, 2.22 UI small of phase travel) before the magnitude term clears it, then the integrator is stepped back and lock returns without a slip. Phase lock is thus held while the phase turns past the code by more than a UI | Phase lock falls at the first lock window end after the change, where the magnitude term fails, so it can stand for up to one window of 256 cycles. The rotation flag is read set only later (519 cycles large, 273 small) | `top:cdr_false_frequency_travel` (both builds); `top:cdr_false_frequency` passes |
| Automatic bring-up from reset on the 0.08 pre-cursor channels (six offsets to +-0.9 of the slew limit on three channels) fails in 3 of 18 long RTL runs of each build; the CI case passes in both builds. Large: +0.9 on the 0.5 channel reaches no valid data after two `PHASE_LOSS` restarts, and -0.9 on the 0.5 channel and +0.9 on the 0.3 channel restart for `PHASE_LOSS` about 350 cycles after valid data. Small, all on the 0.7 channel: -0.9 reaches no valid data after a `PHASE_LOSS` restart, and +0.6 and +0.9 reach valid data and lose it again through `PHASE_LOSS` and `CW_LOSS` restarts, with 11 and 9 valid codewords wrong and flagged | Not traced on the final RTL. No run ends in `CDR_TIMEOUT`, and every failing run has a `PHASE_LOSS` restart. In a lane-model trace of this kind (large build, 0.7 channel at +0.9) the start set leaves the error magnitude nearly flat over the phase, phase lock is set with the integrator 0.18 step per cycle below the line's rate while the phase slips, and the slip goes on through the equalizer step, where the integral path holds, no rotation span decides and the magnitude term passes, until phase lock is lost (`doc/cdr.rst`, Lock detection). RTL and model match in every cycle | `top:acq_auto_precursor_long` (both builds) |
| Manual acquisitions on the pre-cursor channel from the reset configuration (76 runs per build to +-0.9 of the slew limit) miss in 2 runs of the large build and 5 of the small build, none with a slip. Large: at +0.8 of the limit from 0.20 UI phase lock is set after 4,096 cycles, and at +0.3 from 0.70 UI it drops once. Small: three runs at +0.7 lock after 4,352 to 4,864 cycles and hold, and one run each at -0.8 and +0.1 drops lock once. No lock stands with the phase 1 UI or more from the first lock. In the small build the first of two acquisitions in a row at +0.5 of the limit does not set phase lock within the 3,000 cycles before the second data-path reset; the second locks after 2,560 cycles and holds | The first phase lock waits for the second rotation span and for a balanced detector, and the integral gain stays halved until lock, so at the larger offsets the integrator reaches the line's rate late (the first lock of the two-acquisition case takes 2,559 to 3,327 cycles over 40 payload seeds of the lane model). The drops were not traced on the RTL | `top:acq_manual_precursor_long` (both builds), `top:acq_manual_precursor_relock` (small) |
| Pairs of manual acquisitions on the pre-cursor channel, the second from the code the first held, miss in 29 of 228 pairs of the small build and 2 of the large build (-0.9 to +0.9 of the slew limit, 40 payload seeds at each offset from +0.3 to +0.7), every one by a lock later than 4,000 cycles. Small: 31 of 456 acquisitions lock after 4,096 to 5,632 cycles, 13 of them at +0.7. Large: one acquisition at +0.7 and one at +0.3 lock after 4,608 and 4,352 cycles. No lock of these pairs stands with the phase 1 UI or more from where it was set. In the small build the first of two acquisitions at +0.4 of the limit (78.0 ppm, from 0.38 and 0.88 UI) locks after 4,352 cycles and then holds, and a start from reset at +0.7 (136.5 ppm, 0.72 UI) locks after 3,073 cycles (`acq_manual_precursor_from_reset` passes) | The phase detector alone cannot bring the integrator closer to the line than its weak flank allows, and between that point and the slip rates that the rotation spans resolve the lock waits for a frequency step or for the integral path (`doc/cdr.rst`, Acquisition and tracking). RTL and model match in every cycle | `top:acq_manual_precursor_pair` (small), `top:acq_manual_precursor_pairs_long` (both builds) |
| In automatic mode on the large build's 0.7 channel at the target 3 noise, the run without jitter restarts once for `CW_LOSS` after its first valid codeword, leaving 194 measured cycles without a valid codeword on every lane | Not analysed on the RTL. The lane-model bring-up study sees `CW_LOSS` restarts on this channel too | `top:timing_target3_auto_post07_hold_long` (large) |
| In the large build a 40-cycle input drop (20 LSB rms noise in place of the signal) in `DATA_VALID` is followed, after valid data has returned, by a `PHASE_LOSS` restart 497 cycles after the drop, although the phase barely moved | The rotational detector multiplies the vote sum of two half-windows by the change of the error-magnitude sum between them. The burst raises that sum severalfold, so the products at its start and end are far larger than those of a locked lane, and in this run they take the rotation span that ends 494 cycles after the drop to 1.05 times `ROT_DEAD`. The rotation flag then clears phase lock in the cycle it is seen. In the lane model 5 of 13 seeds restart this way in the large build and 1 of 13 in the small build. The dead zones of `doc/cdr.rst` cover jitter and slips but not a step of the error magnitude, so this is a gap of the specified detector | `top:seq_short_drop` (large, `make test-long`), `python -m dv.studies.short_drop_study --builds large --seeds 380,381,...,392` and the same with `--builds small` |
| In the small build a 3,000-cycle loss of signal (input at zero) in `DATA_VALID` restarts the lane for `PHASE_LOSS` and not for `LOS`. The sequencer is in CDR acquire with `SIGNAL_LOW` set during the loss, with one `CW_LOSS` and one `PHASE_LOSS` restart counted and no `LOS` restart, and valid data returns 9,127 cycles after the input returns | The magnitude term of phase lock fails at a lock window end before loss of signal is flagged. RTL and model match in every cycle, and the large build restarts for `LOS` | `top:seq_loss_of_signal` (small) |
| In the small build a 3,000-cycle loss of signal restarts the lane for `PHASE_LOSS` before loss of signal is flagged in 4 of the 6 long runs (0.3 channel with zero input and with noise, 0.5 channel with noise, 0.7 channel with zero input), so no `LOS` restart is counted. Every run is valid again 9,103 to 9,147 cycles after the input returns | Not analysed. RTL and model match in every cycle | `top:seq_loss_of_signal_long` (small) |
| After a loss of signal longer than the first phase lock after a clear, the lane leaves CDR acquire on a phase lock taken on the silent line. Back at +50 ppm (small) it is valid again 8,903 cycles after the return, within the bound, but loses valid data 41 cycles later (`CW_LOSS`, then `PHASE_LOSS`), with 8 of 41 valid codewords wrong and flagged. Back at +25 ppm (large) the first attempt is lost for `PHASE_LOSS` 1,451 cycles after the return and valid data comes after 12,260 cycles, within the bound | Phase lock is set 1,281 cycles after the restart into CDR acquire on the silent line (1,378 and 1,394 cycles into the loss) and stands at the return, so rule 7 enters `EQ_ADAPT` 44 (large) and 57 (small) cycles after it with the integrator cleared by the restart. `settle_i` then holds the integral path through the equalizer and estimate steps, and the small build's integrator reads +5.7 ppm at its first valid codeword. Not analysed further | `top:seq_los_offset` (small) |
| Bring-up and re-acquisition are slower than the figures stated before this release's clock recovery. With the reset values an attempt is bounded by B = 25,095 cycles (75.6 us), where it was 20,999 (63.2 us). Valid data from reset comes 10,047 to 10,160 cycles (large) and 10,088 to 10,313 (small) after `AUTO`, where it came after 5,439 to 6,047 and 5,480 to 8,993, and valid data returns 8,946 to 9,147 cycles after a 3,000-cycle loss of signal, where it returned after 4,850 to 8,669 | `SEQ_EST_DWELL` resets to 0x200, so the estimates adapt for 8,192 cycles instead of 4,096, because with 4,096 a lock step timed out in 11 of 50 lane-model bring-ups on the small build's 0.3 channel without jitter (`doc/control.rst`, Re-acquisition bound). The first phase lock after a clear also waits for the end of the second rotation span, about 1,030 cycles at reset (`doc/cdr.rst`, Lock detection) | long `top:seq_converge_reset_long`, `seq_loss_of_signal_long`, CI `top:seq_converge_reset` |
| Automatic bring-up in the lane model: under the target 3 jitter 5 of 30 runs on the large build's 0.7 channel restart once for `CW_LOSS` after their first valid codeword, 2 of 30 on the small build's 0.3 channel need a second lock step (`LOCK_TIMEOUT`), where the binomial limit of `doc/control.rst` allows none, and 1 of 30 on the large build's 0.3 channel restarts for `PHASE_LOSS` after valid data; without the jitter 1 of 30 on the large build's 0.7 channel restarts once for `CW_LOSS` | The FFE taps' wander costs codeword lock on the 0.7 channel (`doc/jitter_study.rst`, Codeword-lock losses); `ADAPT_STEP.TAPS_LOCK` = 7 removes those losses but raised the large build's target 3 ratio past the target, so it resets to 6. The `PHASE_LOSS` comes from a rotation span of 1.29e6 on a lane whose phase stayed within 0.03 UI: `ROT_DEAD` lies only 1.04 times above the largest span sum of a locked lane under the jitter in the large build (`doc/cdr_lock_range.rst`). The lock-step timeouts were not traced | `python -m dv.studies.bring_up_study` |
| In 4 of 90 small-build lane-model bring-ups under the target 3 jitter (seeds 571, 590 and 599 on the 0.7 channel, 575 on the 0.3 channel) CDR acquire ends with the integrator up to 8.6 ppm from a line at 0 ppm, and the phase then turns 2.9 to 4.1 UI against the data in the equalizer and estimate steps with phase lock held. Phase lock is thus held while the phase turns past the code by more than a UI. The same holds a slip that one rotation span misses before the first lock | While `settle_i` is set the integral path holds, no rotation span decides and the magnitude term passes, so a frequency error left by CDR acquire stays and is not seen until the step ends. Requiring two rotation spans without rotation before the first lock would cost 512 cycles of every acquisition and was not taken (`doc/design_review.rst`). All four runs reach valid data, three of them without a restart | `python -m dv.studies.bring_up_study --ratios 0.3,0.5,0.7 --seed 570 --seeds 30` |
| Automatic bring-up under the target 3 jitter on the small build's 0.3 channel (RTL, 4.303 LSB rms): 2 of 5 runs have more than the 1 % of their valid codewords wrong and flagged that every bring-up test allows (27 and 36 of 2,411), and in 1 of 5 the phase moves 3.25 UI after CDR acquire, more than the 2 UI the test allows, with phase lock held, and a second lock step follows a `LOCK_TIMEOUT` restart; every run comes up in one attempt | Wrong codewords of the 1e-3 noise point under the jitter, spread over the 2,400 cycles after the first valid codeword; the lane model gives the same counts, and puts 14 of 50 runs of this configuration (seeds 570 to 619) above 1 %, 0.92 % on average. Not analysed further | `top:seq_jitter_bring_up_long` (small), `python -m dv.studies.bring_up_study --builds small --ratios 0.3 --seed 570 --seeds 50` |
| Automatic bring-up under the target 3 jitter on the small build's 0.7 channel: the CI run (seed 570, 1.237 LSB rms) has 32 of 2,411 valid codewords wrong and flagged (1.3 %, limit 1 %), with one attempt, no restart and every lock held | The lane model gives the same count. Over seeds 570 to 619 it gives 0.27 % of valid codewords wrong and flagged on average and one run above 1 %, against 0.21 % and one run before this release's clock-recovery change (paired by seed, more wrong codewords in 31 runs and fewer in 14), with more phase walks of about 0.9 UI after CDR acquire (12 runs against 5) and one `CW_LOSS` restart. Not analysed further | `top:seq_jitter_bring_up` (small), `python -m dv.studies.bring_up_study --builds small --ratios 0.7 --seed 570 --seeds 50` |
| Automatic bring-up with a positive frequency offset of 0.1 of the slew limit fails on the 0.3 channel in the lane model (no jitter, the 1e-3 noise, seeds 570 to 574). At +19.53 ppm the small build reaches valid data in none of 5 runs on the 0.3 channel, in 1 of 5 on the 0.5 channel (after a `PHASE_LOSS` restart, 22,774 cycles after `AUTO`) and in every run on the 0.7 channel. At +9.77 ppm the large build reaches it in 3 of 5 on the 0.3 channel and in every run on 0.5 and 0.7 (one with a `PHASE_LOSS` restart). At -19.53 ppm (small, 0.3 and 0.7, 3 seeds each) every run is clean | With the start set the rotational detector's products are far smaller than with an adapted equalizer, and `ROT_DEAD` is set above the sums of an adapted lane under the target 3 jitter. In seed 570 on the small build's 0.5 channel, traced on the clock recovery before the magnitude term, the rotation span that decides in CDR acquire sums 0.70e6 against 1.14e6, phase lock is set 1,283 cycles after the entry with the integrator at -2 ppm, and the phase slips through the equalizer and estimate steps, where the integrator is held and no rotation span decides, until phase lock is lost in the lock step. No top-level test runs automatic bring-up with a frequency offset on these channels | `python -m dv.studies.bring_up_study --builds small --ratios 0.3,0.5,0.7 --seed 570 --seeds 5 --no-jitter --ppm 19.53`, the same with `--builds large --ppm 9.77`, and with `--builds small --ratios 0.3,0.7 --seeds 3 --ppm -19.53` |
| A wrong codeword can leave with only the corrected flag | A t=2 BCH code miscorrects some patterns of three or more errors | `python -m dv.studies.bring_up_study` |
| Outside the whole-chain tests and the bring-up study, the top-level tests expect each pair at the ADC word where the transmit grid puts its first symbol, not at the sample that carries it from the lane's phase | A lane that settles near half a UI from the grid under jitter can then have right codewords counted one codeword off, which can fail a test on a lane that is right; `chain_latency_chase_precode_wraps` and `python -m dv.studies.bring_up_study` place pairs from the lane's phase | `dv/tests/top/bench.py` (`expected_outputs`, `payload_check`) |
| The slope taps' dead zone has a thin margin (largest block phase 52 to 59 without jitter, against the threshold of 64, 1/1024 UI) | The threshold must stay well below the target 3 jitter's phase swing, and one counted block moves a tap by at most half an LSB | `python -m dv.studies.slope_study wander` |
| The trims keep their start values on an all-zero payload, and on the small build's 0.3 channel that payload gives no valid codeword within B (25,095 cycles) | A sub-ADC that sees one level cannot have its offset and gain told apart, and 2 of 16 (small) and 18 of 32 (large) never see a second level | `top:adapt_trims_zeros`, `top:adapt_trims_zeros_long` (both builds) |
| Eye lock holds at the target 3 noise with a margin of only about 1.25 | No threshold at or beyond half the level spacing separates adapted lanes from damaged ones | `python -m dv.studies.eye_study` |
| One of 17 small-build lane-model runs on the 0.3 channel did not converge from the start set | It stayed in CDR acquire with the integrator beyond `INTEG_LIMIT` | `python -m dv.studies.conv_study` |
| The 32-bit monitor counters' saturation is checked only in the model's own tests | About 4e9 events would be needed on the RTL | `make test` (model tests) |
| The saturation arms of the timing correction's window and reference check are never reached in CI | No CI test drives the phase estimate to its limit | `make coverage` |
| Seven cover points are excluded | A swap with a shadow write and two B slots in a row cannot occur; a 32-bit counter or a histogram bin does not saturate within `make test`; no CI test drives a slope tap to its range end or a `SLOPE` write into the cycle of a start-set load, or ends a lock window whose wraps run against the integrator on the rotational detector (`c_wrap_judged`) | `make coverage` |
| The large-build copies of `seq_short_drop`, `seq_inverted_main_tap`, `seq_lock_limit_path`, `adapt_trims` and `adapt_trims_zeros` run only in the long set | CI time | `make test-long` |
| `.ci/run` exceeds its budget of 120 CPU minutes and its aim of half an hour: this release took 122.5 CPU minutes and 35 minutes on 8 cores | The bring-up tests under jitter, the acquisition tests on the pre-cursor channels and the fault table | `.ci/run` |
| A listed test counts as its known failure when any of its own requirement assertions fails, not only the one its entry describes, and the long pre-cursor acquisition tests are listed whole although some of their runs pass | The runner tells a listed test's failure from an error by exception type only, and bench checks raise `BenchCheckError` instead (`doc/verification.rst`, Test sets and CI) | `dv/tests/top/run.py`, `dv/known_failures.txt` |
| Before placement `u_target` leaves +226 ps for wires in both builds, against the 300 ps below which a path is pipelined | The path (target pair thresholds from the detector estimates) is not pipelined in this release (`doc/synthesis.rst`, Whole builds) | `make synth`, `make synth-small` |
| Fault row `m15` (the sign bit of the steady-integrator limit in `avr_cdr_lock`) survives its test | With the rotational detector no CI test ends a lock window whose integrator drift lies between the limit and the widened one while the other phase-lock tests pass; `cdr_jitter_lock`, `cdr_lock_edge_ppm` and `cdr_false_frequency` were tried | `make mutants` (`dv/mutants/known_survivors.txt`) |
| `chain_latency_plain` leaves parts of the netlist unexercised | The test runs with precoding and Chase off, and a changed gate of `avr_demap` went uncaught | `make netlist-check` |
| `make netlist-check` needs `NETLIST_MEMORY_KB` raised for its Icarus step | `iverilog` peaks at 11.0 GB against the default limit of 10 GB, and the check passed with 14 GB | `make netlist-check` |
| `make synth` stops at the netlist | The flow's database step after synthesis passed 16 GB on the large build | `make synth` |

## Documents

`doc/interface.rst` specifies the ports, registers and resets, and
`doc/datapath.rst` the pipeline timing. The unit documents give the
arithmetic of each unit (`adapt.rst` and `control.rst` for adaptation and
the sequencer). `doc/design_review.rst` lists the review findings with their
tests, `doc/verification.rst` the benches, the test plan and the results, and
`doc/synthesis.rst` the synthesis and layout.
