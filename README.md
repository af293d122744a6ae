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
- Baud-rate Mueller-Muller clock recovery on the slicer error against the two-tap target, a second-order loop with a +-300 ppm integrator and anti-windup, one code step per cycle, a rotational frequency detector for acquisition, and phase and eye lock flags.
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

Release 1.0 has every feature above in RTL in both builds, and the lane
brings itself up from reset in automatic mode. No hang is known, and no valid
codeword has been seen wrong without a flag. Release 1.0 is not signed off.
Every missed target and failing test is under Known issues.

| Target | Large build | Small build |
| --- | --- | --- |
| 1. Latency of exactly 48 cycles | met | met |
| 2. CDR lock at +-300 ppm within 4,000 cycles | missed (tracking limit +-97.7 ppm, and inside it on a channel with a 0.08 first pre-cursor 25 of 76 acquisitions miss) | missed (+-195 ppm, and 39 of 76 on that channel) |
| 3. Jitter SER at most twice the jitter-free SER | met on 0.3 and 0.5; on 0.7 met in automatic mode (1.50) and missed at the reset configuration (3.75) | met on 0.3 and 0.5; missed on 0.7 (2.50 in automatic mode, 5.22 at the reset configuration) |
| 4. Detector SER at most 1.25 times ML | met (1.01, 0.98, 1.20) | met (1.04, 0.99, 1.20) |

| Sign-off check | Result |
| --- | --- |
| `make lint`, `make elab` | Pass in `.ci/run` on both builds |
| `make test` | Every CI test passes in both builds, and the known failures are reported without failing the run |
| `make coverage` | 98.9 % of lines and 96.7 % of branches, every unit at least 90 %, every cover point hit or excluded with its reason |
| `make formal` | 15 SymbiYosys tasks pass |
| `make mutants` | 53 faults: 44 caught, 8 proved equivalent, 1 waived, none surviving |
| `make synth`, `make synth-small` | Both whole builds of this release's RTL have no negative slack at 3,012 ps, and three units leave less than 300 ps for wires (Known issues) |
| `make pnr` | 16 of 16 units pass at WC and BC with every net routed and no router violation, and their routed netlists leave reset from X in Icarus |
| `make netlist-check` | All three steps pass on the `make synth-small` netlist of this release's RTL: it leaves reset from X in Icarus with every output known, and `chain_latency_plain` passes on it in Verilator |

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
"long" is `make test-long`. The runs behind each figure are in
`doc/verification.rst` and `doc/synthesis.rst`.

| Target or check | Large build | Small build | Measured by |
| --- | --- | --- | --- |
| 1. Latency 48 cycles | 16 offsets in CI, all 640 cases (160 offsets, four decoder modes), through re-lock and data-path reset | the same | CI `top:latency_all_offsets`, `relock_latency`, long `latency_all_offsets_long` |
| 2. CDR lock within 4,000 cycles, RTL grid to 0.9 of the slew limit | 167 of 168 runs, latest lock 2,305 cycles | 166 of 168, latest 3,329 | long `top:cdr_acquire_grid_post0*_long` and the two listed runs |
| 2. The same from the reset configuration on a channel with a 0.08 first pre-cursor | 51 of 76 runs, every miss at a positive offset | 37 of 76 | long `top:acq_manual_precursor_long` |
| 2. Lock past the slew limit and at +-300 ppm | never locked, valid never high in 200,000 cycles | the same | long `top:cdr_beyond_limit_long`, `cdr_target2_300ppm` |
| 3. Ratio at the reset configuration (slope taps at their start values), channels 0.3, 0.5, 0.7 | 1.22, 1.34, 3.75 (3.43 to 4.06) | 1.31, 1.48, 5.22 (4.82 to 5.63) | long `top:timing_target3_long`, `timing_target3_post07_long` |
| 3. Ratio in automatic mode (slope taps adapted), channels 0.3, 0.5, 0.7 | 1.28, 1.31, 1.50 (1.24 to 1.77) | 1.33, 1.32, 2.50 (2.02 to 2.98) | long `top:timing_target3_auto_long`, `timing_target3_auto_post07_long` |
| 4. Ratio to ML, channels 0.3, 0.5, 0.7 (2e6 symbols) | 1.01, 0.98, 1.20 | 1.04, 0.99, 1.20 | long `mlsd:target4_channel_*` |
| Valid data from reset, automatic mode (bound 20,999) | 6,047, 5,439, 5,552 cycles | 8,993, 5,480, 5,705 | CI `top:seq_converge_reset`, long `seq_converge_reset_long` |
| Valid data from random coefficients | 5,434 to 6,021 cycles | 5,523 to 8,475 | CI `top:seq_converge_random`, long `seq_converge_random_long` |
| Valid again after 3,000 cycles without signal | 4,850 to 4,877 cycles | 5,007 to 8,669 | long `top:seq_loss_of_signal_long` |
| Lock steps timed out at a 1e-3 error rate (p = 0.150) | 19 of 219 | 7 of 207 | long `top:seq_reacquire_statistics_long` |
| Double errors, 12,720 pairs | every codeword exact | every codeword exact | CI `chase:double_errors_*`, `top:double_error_sweep_top` |
| Invariants: no corrected codeword with a nonzero syndrome, one code step per cycle at most | assertions hold in every test, and the slew is proved | the same | CI (`avr_chase`, `avr_rxdsp` assertions), `make formal` (`cdr_slew`) |
| Line and branch coverage | 98.9 % and 96.7 %, both builds merged | | `make coverage` |
| Whole build, cells and least slack at 3,012 ps | 6,304,594 cells, +226 ps | 2,730,428 cells, +226 ps | `make synth`, `make synth-small` |
| Timing correction alone (limits 400,000 cells, +300 ps) | 350,779 cells, +668 ps | 188,600 cells, +626 ps | `make -f syn/Makefile synth-timing_corr` |
| Layout, least WC setup slack of the passing units | | +75 ps (`target`) | `make pnr` |
| `.ci/run`, wall and CPU time | 43 min and 120.6 CPU min on 8 cores beside other jobs (load about 20); 65 min and 111 CPU min on two cores (an earlier design, not repeated) | | `.ci/run` |

## Known issues

| Issue | Reason | Failing tests, or measured by |
| --- | --- | --- |
| Target 2 missed in both builds | One interpolator step per cycle limits tracking to +-97.7 ppm (large) and +-195 ppm (small), and the frequency detector aliases at +-300 ppm | `top:cdr_target2_300ppm` (both builds) |
| Target 3 missed on the 0.7 channel: 2.50 (small) in automatic mode, and 3.75 (large) and 5.22 (small) at the reset configuration | The slicer's wrong decisions at the next symbol sit next to the symbols the detector finds hard and pull the corrected sample toward the wrong sequence. In the lane model the slope meets the target only with true decisions (1.20 large, 1.24 small), no span of 3 to 13 taps meets it (best 3.40, 4.47), no correction linear in the samples meets it even with the true phase (2.11, 2.30), soft look-ahead decisions reach 3.05 and 3.98, and even the exact correction of the wrong decisions gives 2.03 and 2.45 (`doc/jitter_study.rst`, Soft look-ahead decisions) | `top:timing_target3_post07_long` (both), `top:timing_target3_auto_post07_long` (small), `python -m dv.studies.slope_study`, `python -m dv.studies.soft_slope_study` |
| The large build's automatic-mode target 3 run on the 0.7 channel meets the target but its repeated run without jitter restarts once for CW_LOSS after its first valid codeword (194 cycles without valid codewords); in the lane model 1 of 50 seeds without jitter and 2 of 50 with it lose codeword lock after the first valid codeword on that channel | The FFE taps wander by about 1 LSB per adaptation period, and some tap sets on the way give about 3 % symbol errors for one whole 32-cycle period, which is the 64-codeword window of the loss rule (up to 17 uncorrectable against 8); a tap step of 2^-7 written before `AUTO` removed every loss in the lane model but made bring-up under jitter worse, and a step of 2^-7 from the codeword-lock step on is proposed and not yet in the design (`doc/jitter_study.rst`, Codeword-lock losses) | `top:timing_target3_auto_post07_hold_long` (large), `python -m dv.studies.cw_loss_study` |
| Automatic bring-up under the target 3 jitter restarts with 18 of 50 seeds (small) and 25 of 50 (large) on the 0.7 channel | The phase walk after CDR acquire turns into a rotation that phase lock misses, and the large build's 4-cycle rotation monitor reads the jitter as rotation | `top:seq_jitter_bring_up` (small), `python -m dv.studies.bring_up_study` |
| Three of the 336 RTL acquisition-grid runs drop phase lock after setting it, one (small, 0.7 channel, -58.6 ppm) with 13 symbol slips | Not analysed | `top:cdr_acquire_grid_post05_run24_long` (both), `top:cdr_acquire_grid_post07_run18_long` (small) |
| One of 36 runs (0.5 channel, -89.8 ppm) reads no phase lock after 3,000 cycles, with its phase settled within tolerance | Not analysed, and the test reads lock only at its end | `top:cdr_lock_all_channels_run23_long` (large) |
| Manual acquisition from the reset configuration on a channel with an uncancelled first pre-cursor of 0.08 misses phase lock within 4,000 cycles, or slips after it, at most positive offsets. 25 of 76 grid runs fail (large) and 39 of 76 (small), among them +19.5 ppm (large) and +97.7 ppm (small) from 0.2 UI with no lock in 5,998 cycles | Not analysed in these tests. In the runs without lock the integrator ends short of the offset or of the wrong sign (+14.05 ppm at +19.5 ppm, -22.96 ppm at +97.7 ppm), and the small build also locks late at -0.7 to -0.9 of the slew limit | `top:acq_manual_precursor`, `top:acq_manual_precursor_long` (both builds) |
| Phase lock is set while the phase turns past the code at 0.1 to 0.4 step per cycle, in 20 of 28 open-loop runs (large) and 24 of 28 (small) with KP_SHIFT and KI_SHIFT at 31 and FD_EN clear, and held over up to 13.9 UI | The rotation tests see such slow slips only in part (`cdr.rst` gives the slow monitor as reliable from half a step per cycle) | `top:acq_slow_slip`, `top:acq_slow_slip_long` (both builds) |
| Automatic bring-up from reset on the 0.08 pre-cursor channels at an offset gives no valid codeword within B (20,999 cycles) in 14 of 18 runs (large) and 13 of 18 (small), every positive offset among them | Phase lock is not set in CDR acquire, which ends mostly by CDR_TIMEOUT on the 0.3 and 0.5 channels, and the 0.7 channel restarts with PHASE_LOSS. | `top:acq_auto_precursor`, `top:acq_auto_precursor_long` (both builds) |
| Automatic bring-up with the line at a frequency offset (0.6 of the slew limit) gives no valid codeword on any of the three standard channels in the lane model | The start set places the eye about half a UI from the adapted one, which reverses the frequency detector's sign on the 0.3 and 0.5 channels, and the 0.7 channel loops on `PHASE_LOSS`; the RTL tests of bring-up at an offset use the 0.08 pre-cursor channels of the row above | lane model (no committed test) |
| The rotation monitors decide on counts of lock windows that agree in sign, over 4 and 16 cycles, where the clock-recovery rules ask for signed sums of products over at least a jitter period against a dead zone above what the target 3 jitter gives, and a detector window of at least 25 words in the small build | Not built. These monitors miss the false frequency lock and the slow slips above, and the large build's 4-cycle monitor reads the target 3 jitter as a rotation | `top:seq_jitter_bring_up` (small), `top:acq_slow_slip`, `python -m dv.studies.bring_up_study` |
| Codeword lock times out (`LOCK_TIMEOUT`) in 4 of 20 lane-model bring-up runs on the small build's 0.3 channel without jitter, far above the bound of `doc/control.rst` for the reset values (at most 1.1e-5 per lock step at a symbol error rate of 1e-3) | Not analysed on this design | `python -m dv.studies.bring_up_study` (`doc/jitter_study.rst`, Bring-up under jitter) |
| The slope taps' dead zone has a thin margin (largest block phase 52 to 59 without jitter, against the threshold of 64, 1/1024 UI) | The threshold must stay well below the target 3 jitter's phase swing, and one counted block moves a tap by at most half an LSB | `python -m dv.studies.slope_study wander` |
| The trims keep their start values on an all-zero payload, and on the small build's 0.3 channel that payload gives no valid codeword within 20,999 cycles | A sub-ADC that sees one level cannot have its offset and gain told apart, and 2 of 16 (small) and 18 of 32 (large) never see a second level | `top:adapt_trims_zeros`, `top:adapt_trims_zeros_long` (both builds) |
| Eye lock holds at the target 3 noise with a margin of only about 1.25 | No threshold at or beyond half the level spacing separates adapted lanes from damaged ones | `python -m dv.studies.eye_study` |
| A wrong codeword can leave with only the corrected flag (659 of 3,352 wrong codewords in the bring-up study, none without a flag) | A t=2 BCH code miscorrects some patterns of three or more errors | `python -m dv.studies.bring_up_study` |
| One of 17 small-build lane-model runs on the 0.3 channel did not converge from the start set | It stayed in CDR acquire with the integrator beyond `INTEG_LIMIT` | `python -m dv.studies.conv_study` |
| The 32-bit monitor counters' saturation is checked only in the model's own tests | About 4e9 events would be needed on the RTL | `make test` (model tests) |
| The saturation arms of the timing correction's window and reference check are never reached in CI | No CI test drives the phase estimate to its limit | `make coverage` |
| Six cover points are excluded | A swap with a shadow write and two B slots in a row cannot occur; a 32-bit counter or a histogram bin does not saturate within `make test`; no CI test drives a slope tap to its range end or a `SLOPE` write into the cycle of a start-set load | `make coverage` |
| The large-build copies of `seq_short_drop`, `seq_inverted_main_tap`, `seq_lock_limit_path`, `adapt_trims` and `adapt_trims_zeros` run only in the long set | CI time | `make test-long` |
| `.ci/run` may exceed its budget of 120 CPU minutes: this release took 120.6 on 8 cores beside other jobs, and an earlier design took 111 and 65 minutes of wall time on two cores | Model builds with coverage, the lane model and the fault table dominate, CPU time grows on a loaded machine, and neither an unloaded nor a two-core run was made of this release | `.ci/run` |
| A listed test counts as its known failure when any of its own requirement assertions fails, not only the one its entry describes, and the long pre-cursor acquisition tests are listed whole although some of their runs pass | The runner tells a listed test's failure from an error by exception type only, and bench checks raise `BenchCheckError` instead (`doc/verification.rst`, Test sets and CI) | `dv/tests/top/run.py`, `dv/known_failures.txt` |
| Before placement `u_target` leaves +226 ps for wires in both builds, and `u_adapt` +229 ps and the timing correction's block 9 estimate +282 ps in the large build, against the 300 ps below which a path is pipelined | The paths (target pair thresholds from the detector estimates, an offset trim sum, a phase-tap product from the neighbouring block sum) are not pipelined in this release (`doc/synthesis.rst`, Whole builds) | `make synth`, `make synth-small` |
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
