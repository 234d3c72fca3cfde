# sfu: Starfruit-UWB ranging baseband

`sfu` is the ranging baseband of a UWB anchor for game-controller tracking.
It takes 1 GS/s complex samples, two per 500 MHz cycle, finds and
accumulates the preamble, correlates the accumulated symbol with the code
through a memory-based 1,024-point FFT, time-stamps the first path to 1/64
sample, launches transmissions at exact times, computes double-sided
two-way ranging and predicts the range of up to eight controllers at the
host's presentation time. It is Verilog-2005 for ASAP7 at 500 MHz, with a
class-based SystemVerilog testbench.

```
 ADC 2x(I,Q)x8b --> FE --> ACQ --------------------> FFT --> FPD --> TSU --> RNG --> TRK
                    DC,     chip-rate correlator,     16       stats,   RX ts,   DS-TWR,  alpha-beta
                    gain,   detect, align, CFO,       banks,   search   TX       divider  filter,
                    NCO,    marker, delay buffer,     8 bfly,  back,    launch,           predictor
                    time    16-bank accumulator       spectrum 1/64     buffers
                                                         |                 |
 APB4 <--> HOST: registers, code RAM, result FIFO, irq   |                 +--> DAC pulse shaper
           AXI4-Stream CIR readout <---------------------+
```

## Features

- Front end: 8-bit I/Q capture at two samples per cycle, DC removal, gain
  with rounding and saturation, carrier derotator, and a 40-bit system time
  in 1/64-sample units with a host load of bits 39:7 and an atomic snapshot.
- Acquisition: a 256-tap ternary correlator folded over two cycles, noise
  floor and detection over M symbols, chip alignment with drift tracking,
  carrier estimate with a CORDIC and a tracking loop during accumulation,
  marker detection, lost-lock, marker time-out and short-preamble exits, a
  delay buffer whose read side applies one-sample slips from the predicted
  drift, and a 16-bank saturating accumulator with two read-modify-writes
  per cycle.
- Correlation engine: 16 banks with an XOR bank function, eight radix-2
  butterflies, a rotation and XOR swap crossbar, back-to-back passes with
  the idle cycles the pipeline needs, a fixed scaling schedule, and the code
  spectrum computed once per code commit.
- First-path detector: peak and noise statistics, an adaptive threshold, a
  search-back window, 1/8-sample interpolation of the complex CIR with a
  polyphase FIR, and a parabola refinement to 1/64 sample.
- Timestamp unit: RX timestamps from the marker symbol, the mean slip and
  the first path, exact-time TX launch on cycle, lane and 6-bit fine delay,
  late and busy refusal, receiver suspension, and tagged timestamp buffers.
- Ranging and tracker: the asymmetric DS-TWR formula with the
  accumulation-centre drift term, a pipelined multiplier and divider, one
  command every ten cycles, a range and rate filter per controller with
  host-set gains, aging across the wrap of system time, and predictions at
  the presentation time captured with each command.
- Host interface: APB4 registers, code RAM with a guard, a result FIFO that
  never stalls its producers, interrupts, and AXI4-Stream CIR readout with
  truncation. The C register header is `sw/sfu_regs.h`.

The specification of the ports and registers is `doc/interface.rst`, and
`doc/design.rst` leads to the description of each unit.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, one folder per unit, `rtl/sfu.f` is the file list and `rtl/sfu_checkers.f` the bound checkers |
| `rtl/include/` | localparam include files |
| `dv/tb/` | top-level environment, model, scoreboard and tests |
| `dv/unit/` | unit testbenches |
| `dv/models/` | channel, ADC, remote device and pulse shaper models in C |
| `dv/formal/` | SymbiYosys proofs of the correlation engine's schedule |
| `dv/tests/cases/` | test inputs the project generates |
| `dv/tests.txt` | every simulation run of the regression |
| `doc/` | specification and design description |
| `syn/` | timing constraints and the layout flow configuration |
| `sw/` | C register header |
| `tools/` | tool wrappers; `tools/README.rst` says which tool runs each step |

## Building and testing

The test command is `make check`, which runs lint, the elaboration check,
the register-header check, the model self-test, the formal proofs, the
mutants, coverage and every unit and top-level run, and closes with
`N passed, N failed`. The CI entry `.ci/run` installs what is missing and
calls it.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the default build and the seven builds of the top-level sweep |
| `make elab` | synthesis reads the whole design of each of those builds and refuses latches, loops, undriven and multiply driven nets |
| `make test` | the unit and top-level runs of `dv/tests.txt`, in parallel |
| `make accuracy` | the 1,000-exchange range-accuracy target over ten seeds |
| `make formal` | the engine's bank-conflict and pass-order proofs |
| `make mutants` | the 30 deliberate test bugs of `dv/mutants/mutants.tsv`, each on a copy of the tree |
| `make coverage` | line and branch coverage of `rtl/` and the top-level covergroup bins, with Verilator |
| `make synth` | synthesis of the default build at the slow corner |

`make accuracy` and `make synth` run outside `make check`. Every tool that is
not an open one is called from `tools/`, whose `README.rst` names the tool
and version of each step.

## Measured results

Figures are from the default build (N = 1,024, eight controllers, 20-bit
accumulator) unless a size is given.

| Target | Requirement | Measured | Make target (run) |
|---|---|---|---|
| RMS range error, 1,000 exchanges, 10 dB per-sample SNR, 64 accumulated symbols, ±20 ppm, first path 6 dB below an echo 2 ns later | ≤ 5 cm | 1.14 cm | `make accuracy` |
| Correlation engine, end of accumulation to last CIR write | ≤ 1,600 cycles | 1,417 cycles | `make test` (`fft_unit_1024`) |
| CIR against a floating-point correlation, 1 to 1,024 accumulated symbols, N = 256 to 1,024 | ≥ 45 dB SQNR | ≥ 61.8 dB | `make test` (`fft_unit_*`, `fft_channel_*`) |
| RX timestamp after the last preamble symbol, accumulation ended by the marker | ≤ 3,000 cycles | 2,243 cycles (643 at N = 256, 1,156 at 512) | `make test` (`rx_latency_*`) |
| TX start at the programmed sample and fine-delay code | exact | exact for all 128 lane and fine-code pairs, across a time wrap | `make test` (`tx_exact_default`) |
| Predicted range after the remote timestamps are written, every command of a burst | ≤ 200 cycles | 170 cycles | `make test` (`predict_latency_*`) |
| Line and branch coverage of `rtl/` | ≥ 90 % | 99.6 % lines, 99.5 % branches | `make coverage` |
| Mutants killed or proved equivalent | every one, at most two waived | 26 killed, 4 proved equivalent, none waived | `make mutants` |
| FFT bank conflicts and pass order | proved at small sizes | bank groups unbounded at N = 64, 128, 256; pass order bounded (491 to 1,045 cycles) | `make formal` |
| Setup at the slow corner, 2.0 ns | met | missed by 14 ps (layout estimate, 5 % late derate) | `make synth` |

`make synth` gives 262,982 cells, 56,070 of them registers, and
51,454 µm², with 37 macros (36 register files for the accumulator, the FFT
memory and the code spectrum, and one one-port RAM for the delay buffer).

## Known issues

- Setup at the slow corner misses by 14 ps in `make synth` (layout
  estimate with a 5 % late derate; the best figure after two rounds of RTL
  fixes was 43 ps of slack on the previous RTL, and the figure moves by
  50 to 100 ps from one build to the next). The tool's path report, timed
  before repair, shows a worst slack of −243 ps in the butterflies'
  partial products and negative paths in the detector's threshold
  products. One more multiplier stage in the butterfly (seven to eight
  cycles of pipeline) is the next step.
- Hold at the fast corner reads −22 ps on the synthesized netlist with
  ideal clocks. Hold is repaired after clock tree synthesis, which has not
  been run.
- Place and route (`make pnr`), the equivalence check of the routed
  netlist and the gate-level run from an unknown state have not been run.
- The pass-order proofs of the correlation engine are bounded (491 to
  1,045 cycles on scripted frames, 64 or 100 cycles with free inputs); only
  the bank-conflict proof is unbounded.
- The engine's testbench runs on symbols accumulated from the channel
  model at N = 256 and 1,024 only, and none of those cases saturates the
  accumulator.
- The tracker holds a rate-gain divider in each of its 12 command slots,
  about 42,000 cells, to take a command every ten cycles. A pipelined
  divider would be smaller. The ranging unit's slots repeat the same slot
  and divider control, which one shared module could serve.
- `make coverage` leaves out 14 top-level runs of `dv/tests.txt` to stay
  near ten minutes; `python3 dv/scripts/coverage.py --all` runs them.
- Saturation of the accumulator is not reported at the ports; the CIR
  header carries only the engine's saturation flag.
