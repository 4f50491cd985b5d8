# Geelong-DDC

Geelong-DDC is a 2,048-channel wideband channelizing PSK receiver block for
base-station ASICs. It takes 51.2 Msample/s of complex baseband on an
AXI4-Stream input and delivers carrier- and timing-locked soft symbols for
every configured channel of 6.25 to 25 kbaud as 64-bit records on an
AXI4-Stream output. It runs on one 384 MHz clock and is configured over APB4.

```
 AXI4-S in ──> polyphase front end ──> FFT 256 ──> sub-band frame buffer ──> FFT 1024
                (gdc_pfb)               (gdc_fft)    (gdc_subband_buffer)       (gdc_fft)
                                                                                  │
   ┌──────────────────────────────────────────────────────────────────────────────┘
   v
 spectrum pool and bin selector ──> FFT 128 inverse ──> channel conditioning
   (gdc_spectrum_select)              (gdc_fft)           (gdc_condition)
                                                              │
   ┌──────────────────────────────────────────────────────────┘
   v
 symbol engine: AGC, timing, carrier ──> output formatter ──> AXI4-S out
   (gdc_symbol_engine)                     (gdc_output)

 APB4 <──> register file (gdc_regs) <──> scheduler and context manager (gdc_scheduler)
```

## Features

Everything below is built, runs at the top level and is checked against the
Python transaction model bit for bit.

- AXI4-Stream input of 16-bit I and Q at 51.2 Msample/s with input overflow
  and ADC overload detection, and a 64-bit AXI4-Stream record output with
  backpressure and a 4,096-record FIFO. Records derived from an overloaded
  input window carry the overload flag.
- 2x-oversampled polyphase filter bank of 3,072 taps into 256 sub-bands of
  200 kHz, staggered 1,024-point overlap-save transforms, a pool of four
  spectra, and a 128-bin window per channel with a matched-filter profile.
- Per-channel 24-bit NCO, up to two 23-tap half-band stages, log-domain AGC
  with Mitchell logarithm and antilogarithm, cubic Farrow timing recovery with
  a Gardner detector, and a carrier loop for BPSK, QPSK, 8PSK, pi/4-QPSK and
  DQPSK. The carrier loop folds the symbol angle by the number of
  constellation points, pulls in with an FLL and a wide loop, and shifts to a
  narrow loop on lock. The timing and carrier lock detectors use a dwell count
  and hysteresis.
- Shadow channel table with atomic commit at a frame boundary, epochs, one
  restart per change, retry of channels still in flight, and contexts of all
  2,048 channels in SRAM.
- Admission check of every commit. Field ranges are checked first, then a
  load check runs the inverse-transform queue of the new plan twice around the
  frame against the spectrum pool, starting from the backlog of the active
  plan, and rejects a plan that would overrun with its reason and first
  offending channel.
- APB4 register file with indirect access to channels, status, profiles and
  the prototype, an event queue with lock-change events, and one level
  interrupt. Both status words of a channel are read as one snapshot.

## Measured Results

The table gives each stated target with the figure measured and the make
target that measured it.

| Target                                   | Required                 | Measured                                             | Make target |
|------------------------------------------|--------------------------|------------------------------------------------------|-------------|
| Throughput, 2,048 channels at 25 kbaud, ready low half the time, four frames | no sample dropped, no record lost | 0 samples dropped, 0 records lost, 0 overruns, every record bit-exact, every channel within one symbol of time times rate | `make test` (`top_load/throughput`) |
| Selectivity, 64 positions 12.5 kHz or more beyond the band edge | 75 dB | 89.8 dB worst on the RTL, 89.5 dB worst on the model | `make test` (`top_load/selectivity`), `make model-measure` |
| Accuracy, -50 to -6 dBFS                 | 55 dB                    | 64.5 dB at -50 dBFS and 65.2 dB at -6 dBFS on the RTL, 58.4 dB worst on the model | `make test` (`top_load/accuracy`), `make model-measure` |
| QPSK lock, 10 and 16 dB, 200 ppm, 300 Hz | 300 symbols              | 284 symbols worst                                    | `make test` (`loops/lock_qpsk_10`, `loops/lock_qpsk_16`), `make model-loops` |
| 8PSK lock, 16 dB, 200 ppm, 300 Hz        | 300 symbols              | 292 symbols worst                                    | `make test` (`loops/lock_8psk_16`), `make model-loops` |
| 8PSK lock, 10 dB, 200 ppm, 300 Hz        | 300 symbols              | not met, none of the 12 cases locks                  | `make test` (`loops/lock_8psk_10`), `make model-loops` |
| QPSK BER at 1e-3                         | within 0.5 dB of theory  | 0.26 dB                                              | `make test` (`loops/ber_curve`), `make model-loops` |
| Line and branch coverage of the RTL      | 90%                      | 99.2% of lines and 99.2% of branches overall, every cover point hit, one file below 90% of its branches alone | `make coverage` |
| Full-size synthesis at 384 MHz, slow corner | no negative slack     | 452,140 cells, 804,438 um2, +26 ps estimated         | `make synth` |

BPSK locks within 174 symbols at 10 dB in all 12 cases. pi/4-QPSK and DQPSK,
for which the requirements set no lock time, lock within 300 symbols in 11
and 10 of their 12 cases at 10 dB. Lock times and BER are measured on the
symbol engine's own testbench.

## Sign-off

`make pnr` lays out the reduced build unit by unit from one configuration and
one SDC, because the reduced receiver is about 340,000 cells. All eleven
units reach GDS with every net routed, no router DRC violation and no negative
setup or hold slack at the WC and BC corners, and the equivalence checker
proves every routed netlist equal to its RTL. The least margins are +7.9 ps of
setup in the scheduler at WC and +0.8 ps of hold in the output formatter at
BC.
The figures of each unit are in the synthesis and layout section of the
specification. `make gate` runs the top-level reset test on the synthesized
netlist of the reduced top from an unknown state, and every control output is
known after reset.

`make formal` proves without a depth limit that records are neither lost nor
duplicated from the symbol engine's record port to the output stream, and
that no channel has two jobs in flight. The other scheduler properties are
bounded (see the known issues).

## Known Issues

Each line gives an issue and its reason or its measurement.

- 8PSK at Es/N0 10 dB never sets carrier lock in 800 symbols in any of its 12
  cases (`loops/lock_8psk_10`). Two designs beyond the one built were tried on
  the model and acquired no case, because the folded 8PSK angle is mostly
  noise at this level.
- pi/4-QPSK at 10 dB locks at symbol 455 in one case (25 kbaud, -200 ppm,
  -300 Hz), and DQPSK at 10 dB at symbols 307 and 365 in two 6.25 kbaud cases,
  because the timing loop locks late there (`loops/lock_pi4qpsk`,
  `loops/lock_dqpsk`).
- A QPSK signal with 8PSK configured sets carrier lock at 16 dB, because QPSK
  points are 8PSK points and the decisions are correct
  (`loops/no_lock_qpsk_as_8psk`).
- Three scheduler properties (exactly one job per active channel in every
  frame, a commit switching all changed channels at one boundary, one restart
  per change) are checked only by bounded runs of 50 and 52 clocks, short of
  three formal frames and the commit bound. No pool overrun under an admitted
  plan is checked to 232 clocks (260 in `make formal-deep`), which reaches the
  first claims that can find the pool full but no plan change.
- The reduced build has no admission test, because by the model its load
  check can never reject a plan of 256 channels.
- Mutants M10 and M15 survive their tests and are waived with reasons.
- Branch coverage of the carrier loop stays below 90%, because its saturation
  arms are reached by no test, and the two package files get no coverage
  points.
- At full size the sub-band buffer address shows -740 ps before buffering, and
  the estimate after buffering meets the clock by only 26 ps, on the twiddle
  multiply of the 1,024-point transform (`make synth`).
- Only the reset test has run on the synthesized netlist. The other top-level
  tests run millions of clocks and were not run on it.

## Layout

| Folder      | Contents                                                     |
|-------------|--------------------------------------------------------------|
| `rtl/`      | SystemVerilog sources and `.f` file lists of the three builds |
| `include/`  | C register header                                            |
| `dv/`       | Testbenches, the Python transaction model, test inputs, mutants |
| `doc/`      | Specification, interface, word-length study, test plan, review, layout |
| `formal/`   | Formal harnesses and proof scripts                           |
| `syn/`      | Timing constraints, synthesis wrappers and layout settings    |
| `tools/`    | Commands of the team's synthesis, layout and simulation tools |

## Running

The CI entry point is `.ci/run`, which installs the Python packages and runs
the test command below. It needs Verilator 5.052, slang, SymbiYosys, eqy and
the team tools of `tools/` on the path.

```
make ci
```

| Target               | What it runs                                                   |
|----------------------|----------------------------------------------------------------|
| `make lint`          | Verilator `-Wall` and slang on each shipped build               |
| `make test`          | Model self-tests, then every unit and top-level testbench      |
| `make elab`          | Synthesis elaboration: no latch, loop, undriven or multiply driven net |
| `make coverage`      | Line, branch and cover-point coverage against the 90% goal      |
| `make formal`        | SymbiYosys proofs at the formal size (`make formal-deep` runs the deeper bounded run) |
| `make mutants`       | The 30 planted faults, each on a copy, against its test         |
| `make model-measure` | Selectivity and accuracy on the transaction model              |
| `make model-study`   | Word-length study on the transaction model                     |
| `make model-loops`   | Lock time and BER of the loops on the transaction model         |
| `make synth`         | Full-size synthesis and timing estimate                        |
| `make pnr`           | Layout, layout checks and equivalence of each reduced unit     |
| `make equiv`         | Equivalence of each routed netlist with its RTL                |
| `make gate`          | Reset test of the synthesized reduced top from an unknown state |

`make ci` runs lint and the tests, which collect coverage as they run, and
then the four-state tests, elaboration, the coverage report, the mutants and
the proofs side by side. Two full runs of `.ci/run` took 28 and 31 minutes on an
8-core machine. The team's tool commands live in `tools/`, whose
README gives the versions and the step each tool runs.
