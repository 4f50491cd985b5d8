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

## Layout

| Folder      | Contents                                                     |
|-------------|--------------------------------------------------------------|
| `rtl/`      | SystemVerilog sources and `.f` file lists of the three builds |
| `include/`  | C register header                                            |
| `dv/`       | Testbenches, the Python transaction model, test inputs       |
| `doc/`      | Specification, interface, word-length study, test plan, review |
| `syn/`      | Timing constraints                                           |
| `tools/`    | Commands of the team's synthesis, layout and simulation tools |

## Running

The CI entry point is `.ci/run`, which installs the Python packages and runs
the test command below. It needs Verilator 5.052, slang, SymbiYosys and the
team tools of `tools/` on the path.

```
make ci
```

| Target               | What it runs                                                   |
|----------------------|----------------------------------------------------------------|
| `make lint`          | Verilator `-Wall` and slang on each shipped build               |
| `make test`          | Model self-tests, then every unit and top-level testbench      |
| `make elab`          | Synthesis elaboration: no latch, loop, undriven or multiply driven net |
| `make model-measure` | Selectivity and accuracy on the transaction model              |
| `make model-study`   | Word-length study on the transaction model                     |
| `make synth`         | Full-size synthesis (not set up yet)                           |
| `make pnr`           | Place and route of the reduced build (not set up yet)          |

The team's tool commands live in `tools/`, whose README gives the versions
and the step each tool runs.
