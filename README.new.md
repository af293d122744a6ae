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
- APB4 registers with a C header in `sw/`.

## Not built yet

The monitors (`avr_mon`: level histograms, slicer-versus-detector count, FEC
counters and the PRBS checker) are not built, and their window (0x900 to
0x9FF) is unmapped.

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

MEASURED

## Known issues

Each failing test below stays in the suite and is listed in
`dv/known_failures.txt`, so that it runs and is reported without failing CI.

KNOWN
