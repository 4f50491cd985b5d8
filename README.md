# Geelong-DDC

Release 1.1. Geelong-DDC is a 2,048-channel wideband channelizing PSK
receiver block for base-station ASICs. It takes 51.2 Msample/s of complex baseband on an
AXI4-Stream input and delivers carrier- and timing-locked soft symbols for
every configured channel of 6.25 to 25 kbaud as 64-bit records on an
AXI4-Stream output. It runs on one 384 MHz clock and is configured over APB4.
Release 1.1 adds a companion transmitter for the same channel plan,
described under Transmitter below.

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
  a Gardner detector whose loop is nudged off its unstable zero while the
  timing lock metric is low, and a carrier loop for BPSK, QPSK, 8PSK,
  pi/4-QPSK and DQPSK. The carrier loop folds the symbol angle by the number
  of constellation points, pulls in with an FLL and a wide loop, cuts the
  FLL gain near lock, and runs in a narrow loop while the lock dwell counts
  and on lock. 8PSK pulls in with faster first gears whose FLL steps down
  after timing lock, counts its lock dwell only with timing lock, and if it
  has not locked by symbol 320
  (waiting at symbol 128 for timing lock) steps through a schedule of gears
  by symbol count, first with a cross-product FLL on the on-time and
  mid-symbol interpolants, then with second-order loops that narrow in four
  steps. The timing and carrier lock detectors use a dwell count and
  hysteresis.
- Every memory behind the RAM wrapper. A tiling of more than 8 macros gets
  registered request copies, one per group of 8 macros, and a registered read
  tree, so no request register drives more than 8 macros.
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
| QPSK lock, 10 and 16 dB, 200 ppm, 300 Hz | 300 symbols              | 261 symbols worst of 24 cases; over 16 initial timing phases at 25, 12.5 and 6.25 kbaud no case misses (448 cases per level, 278 symbols worst at 10 dB and 196 at 16 dB); 10 QPSK channels of the top level lock at records 86 to 171 | `make test` (`loops/lock_qpsk_10`, `loops/lock_qpsk_16`, `loops/sweep_qpsk_10*`, `loops/sweep_qpsk_16*`, `top/lock_target`), `make model-loops` |
| 8PSK lock, 16 dB, 200 ppm, 300 Hz        | 300 symbols              | 206 symbols worst of 12 cases; over 16 initial timing phases no case misses at 25 kbaud (192 cases, 264 worst), 12.5 kbaud (128, 292) or 6.25 kbaud (128, 245); 7 8PSK channels of the top level lock at records 110 to 177 | `make test` (`loops/lock_8psk_16`, `loops/sweep_8psk_16*`, `top/lock_target`), `make model-loops` |
| 8PSK lock, 10 dB, 200 ppm, 300 Hz        | 300 symbols              | not met, none of the 12 cases locks within 300 symbols; 7 of 12 lock within 5,000 (symbols 1,869 to 2,910) | `make test` (`loops/lock_8psk_10`, `loops/lock_8psk_10_long`), `make model-loops` |
| QPSK BER at 1e-3                         | within 0.5 dB of theory  | 0.26 dB                                              | `make test` (`loops/ber_curve`), `make model-loops` |
| Line and branch coverage of the RTL      | 90%                      | 99.2% of lines and 99.2% of branches overall with the transmitter in the last CI run (7,455 of 7,515 and 3,682 of 3,712), `gdc_carrier.sv` alone below 90% of its branches (81.8%), every cover point hit | `make coverage` |
| Full-size synthesis at 384 MHz, slow corner | no negative slack     | 479,229 cells, 808,558 um2, +20 ps estimated, -357.1 ps on the bare netlist (a product of the carrier loop), at commit 40b8d53 | `make synth` |

BPSK locks within 109 symbols at 10 dB in all 12 cases. pi/4-QPSK and DQPSK,
for which the requirements set no lock time, lock within 223 and 249 symbols
in all 12 of their cases at 10 dB. Lock times and BER are measured on the
symbol engine's own testbench. Noise-only channels and channels read with the
wrong modulation set no lock in 2,000 symbols (`loops/no_lock_noise`,
`loops/no_lock_8psk_as_qpsk`). A channel whose carrier lock flag stays clear
for 512 records after a lock held past record 3,584 starts its acquisition
again. After a +300 Hz carrier step QPSK at 10 dB relocks within 247 records
and 8PSK at 16 dB within 867, and after 256 symbols of fade within 190 and 93
(`loops/relock_step`, `loops/relock_fade`).

## Sign-off

`make pnr` lays out the reduced build unit by unit from one configuration and
one SDC for each block, because the reduced receiver is about 362,000 cells.
All eleven receiver units reach GDS with every net routed, no router DRC violation and no negative
setup or hold slack at the WC and BC corners, and the equivalence checker
proves every routed netlist equal to its RTL. Every unit was laid out on the
present RTL, or has had no change that reaches its synthesis since its
layout (the sub-band buffer, conditioning and the output formatter). The
symbol engine was laid out last, at commit 40b8d53 (`make pnr-symbol`,
123,091 cells, +132.6 ps of setup at WC and +26.0 ps of hold at BC, its
routed netlist proved equal to the RTL). The
least margins are +3.1 ps of setup at WC, on a port-to-port path of its
wrapper, and +10.3 ps of hold at BC, both in the scheduler, which is placed
at a lower density than the other units so that its hold repair finds
room. The figures of each unit are in the synthesis and layout
section of the specification.

The transmitter's nine units are laid out the same way, in its reduced build
of 32 sub-bands and 256 channels. The table gives the least setup slack at
WC and hold slack at BC of each unit, in picoseconds, with the make target
that measured it. Every unit has every net routed and no router DRC or
antenna violation, and the equivalence checker proves every routed netlist
equal to its RTL. Every unit passes every sign-off check. The other
figures are in the transmitter synthesis and layout section.

| Unit           | Setup WC | Hold BC | Make target              |
|----------------|----------|---------|--------------------------|
| `tx_regs`      | +265.2   | +29.8   | `make pnr-tx_regs`       |
| `tx_input`     | +550.8   | +22.7   | `make pnr-tx_input`      |
| `tx_scheduler` | +473.4   | +14.9   | `make pnr-tx_scheduler`  |
| `tx_place`     | +412.2   | +22.1   | `make pnr-tx_place`      |
| `tx_subband`   | +310.5   | +19.6   | `make pnr-tx_subband`    |
| `tx_modulator` | +599.0   | +19.9   | `make pnr-tx_modulator`  |
| `tx_pfb`       | +251.6   | +13.8   | `make pnr-tx_pfb`        |
| `tx_fft128`    | +727.3   | +26.3   | `make pnr-tx_fft128`     |
| `tx_fft1024`   | +526.1   | +25.0   | `make pnr-tx_fft1024`    |

`make synth` synthesizes the full-size receiver. The estimate of the layout
meets the clock with 20 ps to spare, on a product of the carrier loop. Each bank of the sub-band buffer (64 macros) is distributed,
so the sub-band buffer has no endpoint below +200 ps on the bare netlist,
where it showed -575.8 ps before. The bare netlist still misses the clock on datapath operands with
large fan-out (see the known issues).

`make gate` synthesizes the reduced top and runs the top-level tests
`reset_x` and `registers` on the netlist in the four-state simulator from an
unknown state. On the present RTL (commit 40b8d53, 362,992 cells) every control output is
known after reset, and the register test passes (87,819 clocks). It does the same for the reduced transmitter with its `registers`
test, which checks in every clock after reset that every control output is
known, and passes (85,152 clocks, on a netlist of 369,186 cells of the
present RTL).

`make formal` proves without a depth limit that records are neither lost nor
duplicated from the symbol engine's record port to the output stream, and
that no channel has two jobs in flight. The other scheduler properties are
checked by bounded runs whose cover tasks must reach a job, a restart, a
retry and a plan switch within their depth (see the known issues). For the
transmitter it proves the same for the in-flight marks of its scheduler
and ten of its scheduler checker's assertions. It also proves without a depth limit that every accepted record's block is
fetched by the job whose end passes it, emptied by a restart or counted as
dropped with its reason, and never fetched after it has left, that no
spectrum of the pool is added to or freed before its inverse job has read
it, that no completed half-block of the sub-band buffer is read before it is
written or written while it is still being read, and that the synthesis
bank reads only whole transforms of their own age from its history, with
taps older than the rise of RUN read as zero. The transmitter's job issue,
plan boundary and restarts are checked along a scripted trace (Transmitter
Design, section 7), and `make formal-tx_scheduler-timed` checks the
transmit scheduler over every job timing of its register script. `make formal-deep` runs the receiver's three deeper bounded
runs, the symbol input's proof with jobs to four channels and the synthesis
bank's history through its wrap. `make mutants` runs 45 planted faults, 30 in the receiver (21
killed by their tests, 8 proved equivalent, 1 waived) and 15 in the
transmitter (12 killed, 3 proved equivalent). The kill of M44 rests on how the
simulator writes past a packed field, so that mutant is also proved
equivalent. These are deliberate test bugs, each applied to a copy of the
RTL.

## Known Issues

Each line gives an issue, its best figure and the make target that measured
it. The failing tests among them are listed in `dv/known_issues.txt` and do
not fail CI.

- 8PSK at Es/N0 10 dB locks in none of its 12 cases within 300 symbols
  (`loops/lock_8psk_10`, `make test`), and the model locks 2 of 84 within
  300 symbols over carrier offsets from 0 to 300 Hz (`make model-loops`).
  Over 5,000 symbols 7 of the 12 cases lock (symbols 1,869 to 2,910), 3 of
  them without a drop or slip, and 5 never lock
  (`loops/lock_8psk_10_long`). At this level the cross-product frequency
  estimate needs about 7,900 symbols for 1 degree per symbol RMS. On the
  model a spectral FLL on the channel's bin window locks at most 1 of the 12
  cases within 300 symbols, a search over 15 frequency hypotheses 2, and a
  narrow loop started on the true frequency only 4, because timing lock also
  comes late and the lock metric stands little above its set level (`python3
  dv/model/acquisition_study.py`). Neither candidate is built.
- A QPSK signal with 8PSK configured sets carrier lock in all 12 cases at
  16 dB and in one of 12 at 10 dB, because QPSK points are 8PSK points and the
  decisions are correct (`loops/no_lock_qpsk_as_8psk`, `make test`).
- Noise alone sets the timing lock flag in every channel of
  `loops/no_lock_noise`, in 7,662 of its 30,068 records (1,667 before the
  flag had its 64-record clear dwell), because the timing metric's noise
  passes the set level. Carrier lock never sets on noise, so firmware must
  take carrier lock as the sign of a signal (`make test`).
- The Gardner detector still runs on the saturated records that the timing
  lock detector holds, so after silence before a burst the timing integrator
  can start far from its settled value. In the loopback testbench QPSK
  channel 21 has it at about 14,600 against a settled 3,100 when timing lock
  sets, and the loop settles over some 800 records with no symbol error
  (`tx_loopback/loopback_all`, `make test`).
- The scheduler's order, frame, restart and commit-boundary assertions hold
  over every trace only to 48 clocks in the issue set and 72 clocks in the
  scheduler set (0.5 and 0.8 formal frames, `make formal`). Past that they
  are checked along one scripted trace each, to 150 and 280 clocks (1.7 and
  3.2 frames). Cutting the entry fields that no assertion reads out of the
  cone did not make the free runs faster, `abc pdr` decided 2 of 37
  issue-set assertion instances in 18 minutes, and k-induction with
  invariants on the read stages fails at the walk. Unbounded proofs would
  need invariants that tie each owed job to the walk queue, the walk in
  progress and the plan buffer, and that bound how many jobs a channel is
  owed.
- The progress assertions are checked at depths at which they can fail only
  along the scripted traces, to 260 clocks in the issue set
  (`make formal-issue-progress`) and 380 clocks in the scheduler set
  (`make formal-scheduler-progress`, in `make formal-deep`, 2,463 s).
- No pool overrun under an admitted plan is checked over every admitted plan
  pair to 182 clocks (2.1 frames, `make formal`), which reaches a plan switch
  under load, and to 226 clocks in `make formal-deep`.
- The scripted scheduler scenario of `make formal-deep` (280 clocks) does not
  finish reliably within its 3,600 s limit. With every assertion it once
  passed in 3,367 s. Without the restart and progress assertions, which other
  runs check along the same trace, it reached clock 230 in the last run
  (`make formal-scheduler-scenario`).
- The credit-hold bound that the load check assumes is asserted at its
  specified value only in the top-level tests. The scheduler testbenches use
  a bound of 16 frames because their engine model holds credits longer, and
  no formal run checks it.
- Mutant M10 (an elaboration-time width check) is waived with its reason
  (`make mutants`).
- Branch coverage of the carrier loop is 81.8% (36 of 44 arms), because its
  saturation arms are reached by no test, and the three package files get no
  coverage points (`make coverage`). The whole design, with the transmitter,
  was at 99.2% of lines and 99.2% of branches in the last CI run.
- At full size the bare netlist misses the clock by up to 357.1 ps (TNS
  -94,145 ps), on a product of the carrier loop, and in six other
  instances on datapath operands with large fan-out, while the estimate of
  the layout meets it with 20 ps to spare (`make synth`). The same paths meet
  the clock in the layouts of the reduced units.
- Every timing phase sweep and late-run test of the loop tests passes
  (`late_8psk_16` and `late_qpsk_10` replay 14 runs that missed on the
  previous loops), but the model's phase sweep at 25, 12.5 and 6.25 kbaud
  still misses 1 of 18,432 runs over noise seeds 0 to 31 (8PSK at 16 dB,
  held from record 317), 3 over seeds 32 to 63 (one 8PSK run not held within
  600 symbols, two QPSK runs at 10 dB held from records 306 and 315) and 5
  over the 32 held-out seeds from 1,000 (two 8PSK, three QPSK at 10 dB), with
  no drop and no carrier lock set off frequency. A run misses when both flags
  hold only after record 300, when a flag clears after both were set, or when
  carrier lock sets more than about 2 degrees per symbol off the carrier
  (`python3 dv/model/acquisition_study.py --phase-sweep` and `--held-out`).
  The testbench cannot see a carrier lock set off frequency, so it relies on
  the model for that rule.
- The reduced build has no admission test, because by the model its load
  check can never reject a plan of 256 channels.
- Only `reset_x` and `registers` run on the synthesized netlist. The other
  top-level tests run millions of clocks (`make gate`).
- The last run of `make ci` missed both time targets. It took 1,951 s on
  8 cores against 1,800 s, with 14,712 s of CPU time, and replays at
  7,365 s (123 minutes) on 2 cores against 90, beyond the 120-minute limit
  (`python3 dv/timing.py --estimate 2`). The same pieces took about 1.5
  times the CPU time of the run before it, unchanged ones included
  (`tx_loopback/loopback_all` 933 s against 603 s), and that run took
  1,189 s and replayed at 4,186 s. No run was held to 2 cores (test plan,
  section 9.4).

## Transmitter

The companion transmitter `gdc_tx_top`, released in 1.1, synthesizes the
same channel plan. It
takes one 128-bit record of 16 symbols per transfer for any of 2,048 channels
in answer to its own block requests, and delivers 51.2 Msample/s of complex
baseband on an AXI4-Stream output that the DAC transport pulls at its own
rate. It runs on the same 384 MHz clock, has its own APB4 register file and
interrupt, and reuses the receiver's FFT engine, RAM wrappers, event queue,
register access, prototype memory, run control and profile port, and the
scheduler's shadow table, plan builder, plan buffers, commit control,
restart marks and events (Transmitter Design, section 6). The modulator's
carrier sine and cosine come from a module of its own that gives the
receiver's values one clock later, with its slope products split to meet
the clock at full size. The receiver keeps its behaviour, clock for clock.

```
 AXI4-S records ──> symbol queues ──> modulator ──> FFT 128 forward ──> placement and pool
  m_req requests <── (gdc_tx_input)   (gdc_tx_modulator)  (gdc_fft)      (gdc_tx_place)
                                                                               │
   ┌───────────────────────────────────────────────────────────────────────────┘
   v
 FFT 1024 inverse ──> overlap-add buffer ──> FFT 256 inverse and synthesis bank ──> AXI4-S out
   (gdc_fft)            (gdc_tx_subband)        (gdc_tx_pfb)

 APB4 <──> register file (gdc_tx_regs) <──> scheduler and status (gdc_tx_scheduler)
```

Built, wired into the top level and checked against the transaction model
bit for bit, at the top level where the table below names a top-level test
and otherwise in the unit testbenches:

- Per-channel queues of 8 blocks in SRAM with 16-bit sequence numbers and
  restart generations, block requests through a 512-entry request FIFO,
  window, generation, duplicate and enable checks with dropped-record counts,
  a count for a block written after its job was fetched and passed by that
  job's end, burst start and end, underrun with silence and counts, restart
  flush.
- Gray mapping for BPSK, QPSK, 8PSK, pi/4-QPSK and DQPSK with differential
  encoding, a pulse shaper with a symbol-timing NCO at `RATE_STEP` and a
  64-phase pulse table with first-order interpolation, per-channel gain and a
  24-bit carrier NCO, on four MAC lanes at one job per 128 clocks.
- Profile multiply and placement at the bin offset with wrap past bin 0 and
  the (-1)^n of odd bin offsets, a pool of four spectra in even and odd bin
  banks with first-touch marks, overlap-add with tail-valid bits and flushes,
  the (-1)^m of odd sub-bands, and a 256-branch synthesis bank with a
  24-frame history, output scale, saturation with the clip flag in `tuser`, a
  512-sample output FIFO and underflow detection.
- Shadow table and atomic commit with the plan boundary on the issue
  timeline, 16 slots (32 PFB frames) ahead of the bank, one job in flight per
  channel with retry, an admission load check against the 128-point engine,
  the pool and the inverse deadlines that admits every plan of the receiver
  with up to 36 channels in a sub-band, restarts only when a channel is
  enabled or its modulation or rate step changes, and STATUS as one snapshot.

The table gives the transmitter's targets with the figure measured and the
make target that measured it.

| Target                                   | Required                 | Measured                                             | Make target |
|------------------------------------------|--------------------------|------------------------------------------------------|-------------|
| Output bit-exact against the model, all five modulations, 6.25 to 25 kbaud, odd sub-bands and bin offsets, wrap past bin 0, nominal and jittered consumer, reset in mid-traffic, bursts, held and stale records, a full request FIFO drained in the order of posting, a burst that ends in its first job, records that arrive in their job's flight, old-generation records after a restart and a host stalled past its window, commits under traffic, clipping, a block dropped late under a consumer 15% faster than its bound, reset with a commit pending and with the request FIFO full, a random plan with random commits, burst ends, held records, host delay and consumer jitter | every sample | every sample of 0.6 to 3.1 million clocks per test bit-exact | `make test` (`tx_top/mixed`, `tx_top/jitter`, `tx_top/reset_mid`, `tx_top/bursts`, `tx_top/commits`, `tx_top/clip`, `tx_top/pool_wait`, `tx_top/overrun`, `tx_top/reset_commit`, `tx_top/reset_full`, `tx_top/backlog`, `tx_top/burst_end`, `tx_top/late_record`, `tx_top/late_restart`, `tx_top/random`) |
| Throughput, 2,048 channels at 25 kbaud, host answering within one frame, nominal and jittered consumer, four frames after fill | no underrun, drop, overrun or underflow, symbols within one | 0 underruns, 0 dropped records, 0 overruns, 0 underflows, every channel 128 symbols of 128, every sample bit-exact | `make test` (`tx_top_load/throughput`, `tx_top_load/throughput_jitter`) |
| 6.25 kHz raster, 2,048 channels at 6.25 kbaud in sub-bands 64 to 127, two frames after fill | admitted, no underrun, drop, overrun or underflow | admitted, 0 underruns, 0 dropped records, 0 overruns, 0 underflows, every channel 16 symbols of 16, every sample bit-exact | `make test` (`tx_top_load/raster`) |
| Spectral purity, one channel at each of 64 positions, windows 12.5 kHz or more beyond the band edge | 75 dB | 80.1 dB worst (sub-band 192, bin offset 255, at unity gain and scale) | `make test` (`tx_top_load/purity`) |
| Accuracy, -50 to -6 dBFS, in the channel's band against the double-precision model | 55 dB | 60.8 dB worst (-50 dBFS, `OUT_SCALE` 0x2000) | `make test` (`tx_top_load/accuracy`) |
| Loopback into the receiver, all five modulations | every symbol returned after lock | 10 channels lock within 96 to 225 records and hold both flags from then on, 0 symbol errors over 260 to 606 symbols each after lock, every record equal to the models' | `make test` (`tx_loopback/loopback_all`, reduced builds) |
| Accuracy of the model's chosen widths, -50 to -6 dBFS | 55 dB | 66.5 dB worst | `make model-tx-study` |
| Sub-band buffer in macros of 2,048 x 39 bits | 85% of their bits used | 192 macros, 97% used (384 at 56% with 22-bit samples) | `make model-tx-study` |
| Full-size synthesis at 384 MHz, slow corner | no negative slack | 519,043 cells, 867,475 um2, +20 ps estimated (a walk of the scheduler's plan buffer), -119.2 ps on the bare netlist (a profile product of the placement unit) | `make synth-tx` |

The transmitter's own known issues are listed below, each with its best
figure and the make target that measured it, or the reason it has none.

- At full size the estimate meets the clock with 20 ps to spare, and the
  bare netlist misses it by up to 119.2 ps (TNS -474.7 ps) on the profile
  product of the placement unit, whose operand comes from the read stage of
  the profile RAM, and by up to 39.6 ps on the twiddle products of the
  1,024-point transform (`make synth-tx`). The modulator's slope
  products and the bank's lane sums, which missed by 257.7 ps and 193.4 ps,
  were split and have no endpoint below 0 ps. Synthesized alone, the
  modulator (+162.0 ps) and the bank (+116.8 ps) meet the clock on the bare
  netlist, as does the 128-point transform (+49.3 ps), and the 1,024-point
  transform misses it by 20.0 ps on a FIFO write (`make synth-tx_modulator`,
  `make synth-tx_pfb`, `make synth-tx_fft128`, `make synth-tx_fft1024`,
  Transmitter Synthesis and Layout, sections 1.2 and 1.5).
- Of the nine transmitter units of `make pnr`, every one passes every
  sign-off check, with the routed netlist proved equal to the RTL (figures
  in the layout table above). The scheduler first passed at its third attempt,
  after its in-flight counts took the done report from a register, and was
  laid out again at its first attempt after its drain became a parameter
  (`make pnr-tx_scheduler`, Transmitter Synthesis and Layout, section 2.3).
- The transmit scheduler's job, order, frame, commit-boundary and pool-claim
  assertions, with its bound checker, are checked along one scripted trace,
  to 424 clocks (`make formal`). Over every job timing of the scheduler's
  register script, with its load check cut out, they hold to 166 clocks
  (`make formal-tx_scheduler-timed`, outside `make formal`, 2,756 s of CPU
  time), past the first restarts, a move at a plan boundary and a retry but
  short of the second boundary and the restart after a fall and rise of RUN,
  which its covers meet by clocks 209 and 225. The symbol
  input's proof gives jobs to two channels, so the retire buffer never holds
  more than two job ends (`make formal-tx_input-prove`). With jobs to four
  channels the buffer fills (`make formal-tx_input-prove_four`, in `make
  formal-deep`, 384 s of CPU time), but no proof sends a job end into a full
  buffer, and both read only the tag bit of each block. The
  spectrum pool is proved unbounded under the scheduler's pool rule (`make
  formal-tx_place-prove`), a rule that the scheduler's harness checks along
  its scripted trace and over every trace of its register script to 166
  clocks. The sub-band buffer's half-blocks are proved
  unbounded (`make formal`, target `formal-tx_subband-prove`) under the
  scheduler's issue order and lead, a bound of 64 frames on a late block and
  the drain before a rise of RUN. The bank's history is proved unbounded in two
  tasks that each assume the other's assertions a clock late (`make
  formal-tx_pfb-prove`, `make formal-tx_pfb-prove_numbers`), but its cover
  trace ends before the history wraps, which only the wrap script of `make
  formal-deep` meets (`make formal-tx_pfb-wrap`, clock 20,492), and no formal
  trace reads as zero a slot that was valid before RUN was set again.
- Of the transmitter's top-level tests only `reset_x` and `reset_x_one` run
  on the RTL in the four-state simulator, from X and from three random states
  (`make test4-top`), and `registers` on the reduced netlist (`make gate`).
  The unit testbenches run there too (`make test4`).
- The load check admits the receiver's plans with up to 36 channels in a
  sub-band, including the 6.25 kHz raster, but rejects some that the receiver
  admits with more, for example 51 channels in each of five consecutive slots
  (transmit scheduler section 4.3.4). The random test found no bounded plan or
  switch that the receiver admits and the transmitter rejects, with a latest
  completion of 18,842 clocks against a deadline of 27,689
  (`tx_scheduler/random_bounded`, `make test`).
- A move between sub-bands keeps every symbol but shifts the channel's samples
  by the difference of the two slots, up to about 1.3 ms of gap or overlap
  (transmitter ports and registers section 10). Retuning within a sub-band is
  seamless.
- The purity figure falls with the channel level, because the rounding noise
  of the transforms and the synthesis bank does not follow the channel gain.
  At unity gain and scale the worst position has 5.1 dB of margin
  (`tx_top_load/purity`). The transforms round ties to even, so no fixed spur
  remains at the sub-band centres, and the sub-bands at multiples of 64 are
  the weakest positions because every branch of the 256-point instance takes
  the same rounding error there (Transmitter Word-Length Study, section 3.3).
- The purity test runs 32 channels at a time, each in its own sub-band, and
  measures each one on the RTL output less the model's output for the other
  31, so the RTL never runs a channel truly alone (`tx_top_load/purity`). The
  RTL is bit-exact to the model in every phase, so the figure equals the
  model's figure for the channel alone.
- A burst starts at the first job that finds its first block, so a host that
  answers a restart's requests after the channel's next job starts the burst a
  frame later than one that answers before it. The top-level tests answer
  restart requests within a tenth of a frame, and later ones within the full
  bound.

## Layout

| Folder      | Contents                                                     |
|-------------|--------------------------------------------------------------|
| `rtl/`      | SystemVerilog sources and `.f` file lists of the receiver's and the transmitter's three builds |
| `include/`  | C register headers of the receiver and the transmitter       |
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
| `make formal`        | SymbiYosys proofs and bounded runs with their cover tasks at the formal size (`make formal-deep` runs the deeper bounded runs) |
| `make mutants`       | The 45 planted faults, each on a copy, against its test         |
| `make model-measure` | Selectivity and accuracy on the transaction model              |
| `make model-study`   | Word-length study on the transaction model                     |
| `make model-loops`   | Lock time and BER of the loops on the transaction model         |
| `make model-tx-study`| Word-length study of the transmitter on the transaction model   |
| `make synth`         | Full-size synthesis and timing estimate                        |
| `make synth-tx`      | Full-size synthesis and timing estimate of the transmitter     |
| `make pnr`           | Layout, layout checks and equivalence of each reduced unit     |
| `make equiv`         | Equivalence of each routed netlist with its RTL                |
| `make gate`          | Reset and register tests of the synthesized reduced tops from an unknown state |

`make ci` starts the proofs, lint, elaboration and the top-level four-state
resets at once. The two-state tests collect coverage as they run, the
top-level benches and the unit benches side by side with the longest
top-level tests first, and the mutants and the four-state unit tests start
when the unit benches are done. The coverage report comes last. Every job
count follows `nproc`, and the limits of tests and proofs are on CPU time.
`make ci` ends with a time report in `build/timing/report.txt`, and section 9
of the test plan gives the schedule, the limits and the CPU time of each
piece.

The CI aims at 30 minutes on 8 cores and 90 minutes on 2. The last run of
`.ci/run` from a clean clone with an empty HOME, on an 8-core machine with
nothing else running, took 1,951 s and 14,712 s of CPU time, and counted 936
checks passed and 0 failed, with 8 known issues marked known and coverage at
99.2% of lines and 99.2% of branches. Replayed on 2 cores it takes 7,365 s
(123 minutes, `python3 dv/timing.py --estimate 2`), so neither time target
is met by this run (see the known issues). No run of this commit was held to
2 cores, and an earlier run held to 2 cores took 6,521 s (109 minutes).
The test plan (sections 9.4 to 9.7) gives the pieces that were cut and by
how much.
The team's tool commands live in `tools/`, whose
README gives the versions and the step each tool runs.
