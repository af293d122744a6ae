# Avior-RXDSP

Avior-RXDSP is one PAM4 receive lane DSP in SystemVerilog. It takes 160 (or
80) seven-bit ADC samples per clock and returns BCH-corrected payload at a
fixed latency of 48 cycles, from one 332.03 MHz clock, with an APB4 control
port.

```
            +-----------+   +---------------+   +-----------+   +----------+
 adc_i ---->| avr_adc_  |-->| avr_ffe       |-->| avr_mlsd  |-->| avr_     |
 (N x 7b)   | cap       |   | FIR, 2 banks  |   | 4-state   |   | demap    |
            | trims     |   | + DFE slicer  |   | SOVA      |   | Gray,    |
            +-----------+   +-------+-------+   +-----------+   | 1/(1+D)  |
                                    | decisions,                +----+-----+
                                    | error signs                    |
                              +-----v-----+                    +-----v-----+
 pi_code_o <------------------| avr_cdr   |                    | avr_cwlock|
 (6b, 1 step/cycle)           | MM PD,    |                    | aligner,  |
                              | 2nd order |                    | hunt,lock |
                              +-----------+                    +-----+-----+
                                                                     |
 payload_o <-- output --- delay line <--- avr_chase (1 or 2 lanes) <-+
 valid, corrected,         to 48 cycles    BCH t=2, Chase-II
 uncorrectable
                 avr_regs (APB4): configuration and status of every unit
```

## Builds

| Build | Symbol rate | Symbols per cycle | Sub-ADCs | FFE taps | Lanes out |
| --- | --- | --- | --- | --- | --- |
| large (`BUILD=0`) | 53.125 GBd | 160 | 32 | 24 | 2 x 144 bits |
| small (`BUILD=1`) | 26.5625 GBd | 80 | 16 | 12 | 1 x 144 bits |

## Features

- Per-sub-ADC offset and gain trims with per-sub-ADC statistics.
- Block-parallel FFE with 4 pre-cursor taps, 8-bit coefficients and two
  banks swapped at a word boundary.
- One-tap speculative decision-feedback slicer resolved by a parallel prefix.
- Baud-rate Mueller-Muller clock recovery on the slicer error against the
  two-tap target, second-order loop with a +-300 ppm integrator, one code
  step per cycle, anti-windup and a lock detector.
- Four-state sequence detector in 10 (5) sliding blocks of 16 symbols with
  8-symbol warm-up and look-ahead, two-step look-ahead ACS, register exchange
  and 4-bit soft output per bit.
- Gray demapping and optional 1/(1+D) mod 4 precoding inverse.
- Codeword alignment from syndromes with two coset patterns, alignment
  epochs, lock after 32 clean codewords, loss after 8 uncorrectable in 64 or
  64 codewords without a zero syndrome.
- Shortened BCH(160,144) t=2 decoder in closed form with Chase-II over the
  three least reliable bits.
- APB4 registers with a C header in `sw/`.

## Not built yet

Adaptation (`avr_adapt`), the start-up sequencer (`avr_seq`) and the monitors
(`avr_mon`). Their rules are specified in `doc/control.rst`. Until they exist
the lane is run in manual mode: software loads the coefficients, estimates,
levels and trims and sets the enables.

## Running

```
make lint elab test mutants   # what CI runs (.ci/run)
make test-long           # adds the long measurements
make -f syn/Makefile synth-units   # unit synthesis on ASAP7
python scripts/mutants.py run      # deliberate faults against their tests
```

`make venv` creates `.venv` with the Python packages of
`dv/requirements.txt` (cocotb 2.1, cocotbext-apb, NumPy, SciPy, galois,
pytest). Verilator 5, slang, Yosys and Verible must be on the path.

## Documents

`doc/interface.rst` specifies the ports, registers and resets.
`doc/datapath.rst` gives the pipeline timing, and the unit documents give the
arithmetic of each unit. `doc/design_review.rst` lists the review findings
with their tests.

## Measured results

Figures from the benches named in each row. Targets are the requirements'
figures.

| Target or check | Result | Measured by |
| --- | --- | --- |
| 1. Latency 48 cycles from ADC word to payload | Holds in both builds at 16 offsets in CI (all four Chase and precoding modes), across a re-lock, and after a data-path reset | `make test` (`top:latency_all_offsets`, `top:relock_latency`, `top:chain_latency_*`, `top:lock_dp_reset_mid_traffic`) |
| 2. CDR lock at +-300 ppm within 4,000 cycles | Missed (see known issues). The largest offset that locks from every start is +-40 ppm (large) and +90/-80 ppm (small) in the model on the 0.5 channel; the coarser RTL range test reaches 68.4 ppm (large) and 97.7 ppm (small) | `make test` (`top:cdr_target2_300ppm`), `make test-long` (`top:cdr_lock_range_long`, `doc/cdr_lock_range.rst`) |
| 3. Jitter: SER at most 2x the jitter-free SER | Missed in the model on all three channels (2.7x to 31x). A modelled feed-forward timing correction brings the 0.3 and 0.5 channels to 1.1x to 2.0x | `python -m dv.studies.jitter_study --builds small large` (`doc/jitter_study.rst`) |
| 4. Detector SER at most 1.25x floating-point ML at 1e-3 | Two-tap targets 0.3, 0.5, 0.7: 1.00 to 1.02 (2e6 symbols). Channels with equalized post-cursors 0.36 and 0.59: 1.00 to 1.01. Channel with equalized post-cursor 0.95: 1.47 to 1.51, missed | `make test-long` (`mlsd:target4_*`, `doc/verification_mlsd.rst`) |
| Every codeword with at most two errors comes back exact | All 12,720 double-error pairs, Chase on and off and with adversarial reliabilities on the decoder bench, Chase off at the top level in CI, Chase on with steered reliabilities at the top level in the long run | `make test` (`chase:double_errors_*`, `top:double_error_sweep_top`), `make test-long` (`top:double_error_sweep_top_adversarial_long`) |
| No corrected codeword with a nonzero syndrome | Assertion in `avr_chase` in every test, and re-encoding checks on the decoder bench | `make test` |
| Interpolator code moves at most one step per cycle | Assertion in `avr_rxdsp`, checked every cycle of every closed-loop test | `make test` |
| Idle payloads during codeword search | All-zero and all-one payloads from 16 starting offsets per build lock only at the true offset | `make test` (`top:lock_search_idle_payloads`) |
| Unit timing before placement, ASAP7 slow corner, 3,012 ps | Worst slack +870 ps (FFE slice and slicer; +1,167 ps after the slicer moved to registered thresholds), +1,423 ps (detector stage), +1,009 ps (detector block, 470,479 cells), +1,306 ps (decoder lane with 4 test patterns) | `make synth-units` (`doc/synthesis.rst`) |
| Deliberate faults | Of the register and decoder faults in `dv/mutants/mutants.tsv`, 3 of 4 are caught and one is waived (it falls in simulation-only check code). The other 26 have not been run | `make mutants` |

`.ci/run` (lint, elab, test and the register and decoder faults) took 22
minutes on the 8-core machine it was run on.

## Known issues

Each failing test below stays in the suite and is listed in
`dv/known_failures.txt`, so that it runs and is reported without failing CI.

- Target 2 cannot be met under the one-step slew invariant, which limits
  tracking to +-97.7 ppm (large) and +-195 ppm (small). The test at
  +-300 ppm runs and fails as expected. The lock range actually reached is
  far smaller, +-40 ppm (large) and +90/-80 ppm (small) in the model
  (`doc/cdr_lock_range.rst`), and `top:cdr_lock_range_long` fails.
- The clock recovery does not acquire at 0.92 of the slew limit on the
  positive side (`top:cdr_lock_edge_ppm`, both builds; the large build locks
  at -89.8 ppm). While symbols slip, the phase detector's average pulls the
  frequency integrator the wrong way. A sweep of the loop gains found no
  setting that fixes it, so a frequency-acquisition aid is needed.
- Past the slew limit the code steps against the offset direction in most
  cycles. `CDR_LOCK` can read 1 while symbols slip, past the limit
  (`top:cdr_past_slew_limit`, `top:cdr_target2_300ppm`) and also inside it,
  from +40 ppm on the 0.7 channel in the large build. Above about half the
  slew limit the integrator also settles short of the offset.
- Target 3 is missed in the model on every channel (`doc/jitter_study.rst`).
  The feed-forward timing correction that the plan reserves five latency
  cycles for is modelled but not built, and even modelled it misses on the
  0.7 channel.
- Target 4 is missed on the channel whose equalized post-cursor is 0.95
  (`mlsd:target4_channel_post07`): the 8-symbol warm-up and look-ahead are too
  short above a post-cursor of about 0.8.
- Adaptation, the sequencer and the monitors are not built, so convergence
  from reset and random coefficients, re-acquisition by the sequencer, and
  the monitor registers are untested. Their rules are in `doc/control.rst`
  and their tests are planned in `doc/verification.rst`.
- Only the register and decoder faults of the fault table run in CI. The
  other units' faults have not been run: the clock recovery's own tests do not
  all pass yet, and each of the others needs a top-level build per fault.
- Coverage, formal proofs, `make synth` on the whole large build and
  `make pnr` do not exist yet. The detector block synthesizes to 470,479
  cells, far above what one place-and-route run can take here, and the
  reduced-size detector block for place and route is not built.
- The whole-chain test with Chase and precoding allows up to 1 % of codewords
  that decode wrong with a flag raised. That limit was chosen after a run and
  is not derived from a requirement.
- Only 16 of the 160 offsets are swept in CI for idle-payload search and
  latency. The full sweeps (`make test-long`) were run only in part: the
  all-offset idle search on the small build up to 171 of 320 cases, the
  all-offset latency sweep not at all.
- On the decoder bench, with random initial values and Verilator seed 11, the
  corrected-syndrome assertion fires in Verilator's evaluation at time 0,
  before any clock edge. The bench uses seed 5.
