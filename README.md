# sfu: Starfruit-UWB ranging baseband

`sfu` is the ranging baseband of a UWB anchor for game-controller tracking.
It takes 1 GS/s complex samples, two per 500 MHz cycle, finds and
accumulates the preamble, correlates the accumulated symbol with the code
through a memory-based 1,024-point FFT, time-stamps the first path to 1/64
sample, launches transmissions at exact times, computes double-sided
two-way ranging and predicts the range of up to eight controllers at the
host's presentation time. It is Verilog-2005 for ASAP7 at 500 MHz, with a
class-based SystemVerilog testbench. This is release 1.0.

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
  per cycle and a sticky saturation flag per frame, reported in the RX
  result and the CIR header.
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
  accumulation-centre drift term, a pipelined multiplier, pools of shared
  radix-4 dividers (three for ranging, five for the tracker), one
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
| `dv/aoa/models/` | reference model of the angle-of-arrival block's results in C |
| `dv/formal/` | SymbiYosys proofs of the correlation engine's schedule and of the angle-of-arrival block's FIFO, tap correlators, cross products and result latency |
| `dv/mutants/` | the mutant table, its draw and run scripts and the equivalence proofs |
| `dv/gl/` | gate-level testbench wrappers |
| `dv/tests/cases/` | test inputs the project generates |
| `dv/tests.txt` | every simulation run of the regression |
| `doc/` | specification and design description |
| `syn/` | timing constraints, the layout flow configuration and its report script |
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
| `make test` | the unit and top-level runs of `dv/tests.txt`, directed and constrained-random, in parallel |
| `make formal` | the engine's bank-conflict and pass-order proofs, and the angle block's FIFO, period, sum and latency proofs (`doc/formal.rst`) |
| `make mutants` | the 38 deliberate test bugs of `dv/mutants/mutants.tsv`, each on a copy of the tree, and the proofs of those that cannot change an output |
| `make coverage` | line and branch coverage of `rtl/` and every covergroup bin of the top-level testbench, with Verilator |
| `make accuracy` | the 1,000-exchange range-accuracy target over ten seeds |
| `make synth` | synthesis of the default build at the slow corner, with the cells and area of each unit |
| `make pnr` | synthesis, place and route at the WC and BC corners, the sign-off figures, and the routed netlist against the RTL |
| `make equiv` | the synthesized netlist against the RTL |
| `make gl-exchange` | an exchange with a ranging result on the synthesized netlist with the kit's cell models |
| `make gl-reset` | the synthesized netlist started from unknown values, with every control output known after reset |

`make accuracy`, `make synth`, `make pnr`, `make equiv` and the gate-level
targets run outside `make check`. Every tool that is not an open one is
called from `tools/`, whose `README.rst` names the tool and version of each
step.

## Measured results

Figures are from the default build (N = 1,024, eight controllers, 20-bit
accumulator) unless a size is given.

| Target | Requirement | Measured | Make target (run) |
|---|---|---|---|
| RMS range error, 1,000 exchanges, 10 dB per-sample SNR, 64 accumulated symbols, ±20 ppm, first path 6 dB below an echo 2 ns later | ≤ 5 cm | 1.10 cm | `make accuracy` |
| Correlation engine, end of accumulation to last CIR write | ≤ 1,600 cycles | 1,420 cycles | `make test` (`fft_unit_1024`) |
| CIR against a floating-point correlation, 1 to 1,024 accumulated symbols, N = 64 to 1,024, clipped accumulations included | ≥ 45 dB SQNR | ≥ 61.8 dB | `make test` (`fft_unit_*`, `fft_channel_*`) |
| RX timestamp after the last preamble symbol, accumulation ended by the marker | ≤ 3,000 cycles | 2,272 cycles (721 at N = 256, 1,184 at 512) | `make test` (`rx_latency_*`) |
| TX start at the programmed sample and fine-delay code | exact | exact for all 128 lane and fine-code pairs, across a time wrap | `make test` (`tx_exact_default`) |
| Predicted range after the remote timestamps are written, every command of a burst | ≤ 200 cycles | 128 cycles | `make test` (`predict_latency_*`) |
| Line and branch coverage of `rtl/`, covergroup bins | ≥ 90 %, every bin | 99.7 % lines, 99.7 % branches, 493 of 493 covergroup bins and 16 of 16 cover properties | `make coverage` |
| Mutants killed or proved equivalent | every one, at most two waived | 38 rows: 29 killed, 9 proved equivalent, none waived | `make mutants` |
| FFT bank conflicts and pass order | proved at small sizes | bank groups unbounded at N = 64, 128 and 256; pass order bounded (scripted frames to 606, 818 and 1,196 cycles, free inputs to 115 and 78 cycles) | `make formal` |
| Angle block: FIFO order and drops, tap periods and sums, cross-product rings and sums, close-to-done and done-to-push times | proved at N = 256, W = 16 | FIFO (depths 2 and 4), tap periods and adder terms unbounded, adder runs to 262 cycles, cross products to 240 (two periods), angle unit to 100 (one frame) | `make formal` |
| Setup at the slow corner, 2.0 ns, synthesis | met | met by 67 ps (layout estimate), worst +47 ps before repair | `make synth` |
| Place and route, WC and BC corners | no negative setup or hold slack, every net routed, no DRC | WC setup +259.8 ps and hold +32.0 ps, BC setup +715.0 ps and hold +3.3 ps, no unrouted net, no router DRC | `make pnr` |
| Routed netlist equal to the RTL | proved | proved, with the 37 macros compared at their pins | `make pnr` |
| Gate level: an exchange with a ranging result, and a start from unknown values | pass | both pass on the synthesized netlist | `make gl-exchange`, `make gl-reset` |

`make synth` gives 285,456 cells, 68,879 of them registers, and
55,766 µm², with 37 macros (36 register files for the accumulator, the FFT
memory and the code spectrum, and one one-port RAM for the delay buffer).
Its second run keeps the unit borders and builds the units in place, which
gives these figures per unit (290,029 cells in all, area with the macros):

| Unit | Cells | Area (µm²) |
|---|---|---|
| `sfu_fe` | 7,992 | 1,218.7 |
| `sfu_acq` | 58,013 | 16,429.0 |
| `sfu_fft` | 89,237 | 17,620.8 |
| `sfu_fpd` | 35,103 | 5,426.6 |
| `sfu_tsu` | 11,119 | 1,883.0 |
| `sfu_rng` | 21,833 | 3,448.4 |
| `sfu_trk` | 45,957 | 7,014.2 |
| `sfu_host` | 20,762 | 3,070.1 |

The routed block has 329,733 standard cells in 47,614 µm² of cell area and
37 macros in 11,220 µm², in a core of 139,879 µm² (`make pnr`). It was laid
out whole, on the first attempt, with no hold margin. `tools/logs/` keeps
the verdict lines of that run.

The shared divider pools replaced one divider per slot. Each unit
synthesized alone, the ranging unit went from 23,186 to 21,872 cells and
the tracker from 44,697 to 45,762 cells. The pool saved about 4,600 cells in
the tracker and let it drop from 12 slots to 8, but the operand copies and
narrower digit products that the tracker loop then needed to meet the clock
took about 5,700 back.

## Known issues

- Synthesis meets 2.0 ns by 67 ps by its layout estimate, short of the
  200 ps that was aimed for to leave room for layout (`make synth`). Two
  rounds of RTL fixes brought it from a 14 ps miss to this figure, and the
  routed block closes with 259.8 ps at the slow corner (`make pnr`). Paths
  still under 200 ps before repair include the front end's DC loop, a
  one-cycle feedback (125 to 199 ps), the derotator's high partial
  products (116 to 190 ps), the timestamp unit's transmit flags, which reach
  `STATUS`, the code guard and `pslverr` without a register (about 147 ps
  at `prdata`), and the result FIFO's writes (about 190 ps). The figures
  move by 50 to 100 ps from one build to the next.
- Hold at the fast corner after layout is +3.3 ps (`make pnr`). It is
  positive, with no hold margin set in the flow.
- The equivalence job runs with the checker's glitch rule on clocks and
  clears turned off, because with it on the checker gives no answer at the
  flop of the reset synchronizer. Glitches on the clock and the
  synchronized reset are therefore not checked. An x of the RTL is taken
  as a don't-care.
- The gate-level exchange reads probe nets inside the top, so the netlist
  runs beside an RTL copy of the top that supplies them. Every port of the
  netlist is compared with that copy in every cycle.
- The pass-order proofs of the correlation engine are bounded (scripted
  frames to 606, 818 and 1,196 cycles, free inputs to 115 and 78 cycles);
  only the bank-conflict proof is unbounded.
- With a first path 3 to 6 dB below its echo at N = 512, the detector
  sometimes reports a path about 20 samples early, because a correlation
  sidelobe there rises above the fraction of the peak that the threshold
  uses. This follows the specified rule, and the random runs bound such
  RX timestamps by the search-back window (`random_n512_c2_weak_first`).
- A rise of the noise level while the receiver searches (a channel SNR
  step from 20 to 10 dB) can give a false detection that ends as
  `RX_LOST_LOCK`, after which the receiver searches again. The noise floor
  adapts only as fast as its running mean. `rx_mix` changes the channel
  with the receiver off.
- The proofs of mutants m36 and m37 start unreset registers and RAM words
  at zero in both copies, and the proof of m40 covers the bank shapes of
  the engine and the accumulator at N = 1,024, not every RAM shape of the
  swept builds.
- The functional coverage monitor cannot see the TX push into the result
  FIFO, so three pushes in one cycle have no bin (`fifo_corners` checks
  that case). A soft reset's receive state and a refused code write's
  guard source are binned only when the test read `STATUS` in the 64
  cycles before.
- `make coverage` builds five of the top-level parameter sets to stay near
  ten minutes; `python3 dv/scripts/coverage.py --all` builds every set.
