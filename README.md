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
  multi-bit slicer error, nine-tap differentiator, same latency in bypass.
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
make lint elab test mutants   # what CI runs (.ci/run)
make test-long                # adds the long measurements
make synth                    # whole large build on ASAP7, hierarchy kept
make synth-units              # unit synthesis on ASAP7
```

`make venv` creates `.venv` with the Python packages of
`dv/requirements.txt` (cocotb 2.1, cocotbext-apb, NumPy, SciPy, galois,
pytest). Verilator 5, slang, Yosys and Verible must be on the path, and
`make synth` needs the OpenROAD flow scripts (`FLOW_HOME`).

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
| 1. Latency 48 cycles from ADC word to payload | Holds in both builds at 16 offsets in CI (Chase and precoding on and off), across a re-lock, after a data-path reset, and with the timing correction on and in bypass | CI (`top:latency_all_offsets`, `top:relock_latency`, `top:chain_latency_*`, `top:timing_chain_*`, `top:lock_dp_reset_mid_traffic`) |
| 2. CDR lock at +-300 ppm within 4,000 cycles | Missed (one code step per cycle limits tracking to +-97.7 ppm large and +-195 ppm small). In the model grid to +-0.9 of the slew limit (both builds, three channels, eight phases), every run locks without a slip and settles; 13 of 432 runs lock after 4,095 to 4,607 cycles. On the RTL, CI's grid subset passes in both builds | CI (`top:cdr_target2_300ppm`, `top:cdr_acquire_grid`), `python -m dv.studies.cdr_acq_study` (`doc/cdr_lock_range.rst`) |
| 3. Jitter: SER at most 2x the jitter-free SER | With the timing correction, in the bit-exact lane model: large 1.19, 1.29, 2.00 and small 1.27, 1.45, 2.43 on the 0.3, 0.5 and 0.7 channels (intervals in `doc/jitter_study.rst`). Missed on the 0.7 channel. The RTL matches the model word for word under jitter in CI | `python -m dv.studies.jitter_study --builds small large` (`doc/jitter_study.rst`), CI (`top:timing_chain_jitter`) |
| 4. Detector SER at most 1.25x floating-point ML at 1e-3 | Through the three channel models (2e6 symbols): 0.3: 1.04 small, 1.01 large; 0.5: 0.99, 0.98; 0.7: 1.20 (95 % interval 1.14 to 1.26) small, 1.20 (1.13 to 1.26) large. Met, with a thin margin on 0.7 | `make test-long` (`mlsd:target4_channel_*`, `doc/verification_mlsd.rst`) |
| Convergence from reset in automatic mode | Large build: data valid 5,534 (0.5) and 6,558 (0.7) cycles after AUTO, small build: 8,992 (0.3) and 5,479 (0.5) (bound 20,999), payload and model match. Small build 0.7 channel: data valid after 11,332 cycles, then codeword lock is lost (known issue) | CI (`top:seq_converge_reset`), `top:seq_converge_reset_post07` |
| Every codeword with at most two errors comes back exact | All 12,720 double-error pairs, Chase on and off and with adversarial reliabilities on the decoder bench, Chase off at the top level in CI | CI (`chase:double_errors_*`, `top:double_error_sweep_top`) |
| No corrected codeword with a nonzero syndrome | Assertion in `avr_chase` in every test, and re-encoding checks on the decoder bench | CI |
| Interpolator code moves at most one step per cycle | Assertion in `avr_rxdsp`, checked every cycle of every closed-loop test | CI |
| Random initial values | The decoder's case tests and the top's plain chain test pass from random initial values on three seeds in both builds | CI (`chase` bench with seeds 11 and 23 as well as 5, `top:chain_latency_plain_init*`) |
| Register map | The C header, the documents and the RTL agree register by register in every window | CI (`top:regs_*`) |
| Unit timing before placement, ASAP7 slow corner, 3,012 ps | Detector block 221,660 cells (was 470,479), worst slack +1,201 ps. Detector pair unit +1,491 ps, stage +1,391 ps. The FFE and decoder figures of `doc/synthesis.rst` are from the first build | `make synth-units` (`doc/synthesis.rst`) |
| Whole large build | `make synth` was started and did not finish in this release's runs, so it has no figure | `make synth` |
| Deliberate faults | 31 rows in `dv/mutants/mutants.tsv` (deliberate test bugs, applied to a copy). CI runs the register and decoder rows: two caught, one waived (simulation-only check code), and the register row is caught by `top:regs_idle_bus` | `make mutants` |

`.ci/run` took 52 minutes up to the end of `make test` (about 10 for the
environment, lint and elaboration, 42 for the tests, of which the large top
level alone took 35), and the register and decoder fault runs 7 minutes
more, on the 8-core machine it was run on while a synthesis run and other
builds shared it.

## Known issues

Each failing test below stays in the suite and is listed in
`dv/known_failures.txt`, so that it runs and is reported without failing CI.

- Target 2 cannot be met under the one-step slew invariant, which limits
  tracking to +-97.7 ppm (large) and +-195 ppm (small). The test at
  +-300 ppm runs and fails (`top:cdr_target2_300ppm`). In the large build
  phase lock reads 1 at +-300 ppm while symbols slip
  (`top:cdr_beyond_limit`), because the 16-cycle frequency-detector window
  aliases at that rotation.
- In the large build the loop does not lock at 0.92 of the slew limit within
  3,000 cycles (`top:cdr_lock_edge_ppm`). In the model grid 13 of 432 starts
  lock only after 4,095 to 4,607 cycles, because the frequency detector keeps
  stepping on noise after the phase has stopped slipping. The long grids and
  `top:cdr_lock_range_long` have not been run on the RTL.
- Target 3 is missed on the 0.7 channel (2.00 large, 2.43 small, best 1.92
  large with a gain of 160). `top-large:timing_target3_long` is listed.
- Automatic bring-up from the start set of the reset values (taps 3 and 5
  at -8 and -24, target H0 40 and H1 20, equalizer dwell 32 units) passes
  on every channel of the large build, but not on the 0.7 channel of the
  small build: from reset codeword lock is lost after data valid, and from a
  random start codeword lock never locks (`top:seq_converge_reset_post07`,
  `top:seq_converge_random`). In the lane-model sweep
  (`python -m dv.studies.conv_study`, `doc/adapt.rst`) one small-build run
  on the 0.3 channel stays in CDR acquire with the integrator parked beyond
  its lock limit. In the large build `top:seq_inverted_main_tap`,
  `top:seq_reacquire_statistics` and the idle-payload case of
  `top:adapt_trims` still fail after a passing bring-up (known failures).
- An all-zero payload does not let the trims converge from the start set:
  no sub-ADC decides both halves of the eye, so the trims hold their start
  values and end 7.07 (offset) and 6.95 (gain) counts rms from the
  compensating values, against bounds of 2 and 3. On that payload the levels
  also drift and the lane loses phase lock (`top:adapt_trims`).
- From an inverted main tap, CDR acquire is entered 11,535 cycles after data
  valid was left, inside the bound of 18,439 for a path with an eye-loss
  restart, but the lane then keeps losing phase lock in the equalizer step
  and does not reach data valid again (`top:seq_inverted_main_tap`).
- At the noise of a 1e-3 symbol error rate 32 of 34 lock steps time out, so
  the re-acquisition bound is not measured statistically on the RTL
  (`top:seq_reacquire_statistics`). In the model the lane converges to a
  detector error rate of 1.6e-2 there, because the start value of tap 3 is 0
  and the tap is held while the CDR loop is closed. A start value of -14 or
  -8 gives 1.2e-3 or 8.2e-4 and data valid in the model. The test's own error
  rate is lined up five cycles short of the timing correction's latency and
  reads 0.75. The bound and its miss probability are derived in
  `doc/control.rst`.
- A restart of CDR acquire does not clear the frequency integrator, so a
  frequency run-away survives every restart until a data-path reset.
- Target 4 on the 0.7 channel is met with an interval that reaches 1.26. The
  detector keeps every branch metric term and clips the distance at 39,
  because dropping the term common to a step saved no width at an
  acceptable target-4 cost in the study.
- The monitors have no tests of their own in the suite yet.
- `make synth` on the whole large build did not finish, `make pnr`,
  coverage and formal proofs do not exist yet, and the timing correction,
  adaptation and sequencer have not been synthesized.
- Only the register and decoder rows of the fault table run in CI. Each
  other row needs a top-level or detector build, which does not fit the CI
  time. The other rows have not been run.
- `.ci/run` takes longer than the 15 minutes aimed at (see above).
- The whole-chain test with Chase and precoding allows up to 1 % of codewords
  that decode wrong with a flag raised. That limit was chosen after a run and
  is not derived from a requirement.
- Only 16 of the 160 offsets are swept in CI for idle-payload search and
  latency. The full sweeps (`make test-long`) were not run to completion.
