# sfu: Starfruit-UWB ranging baseband and angle-of-arrival block

`sfu` is the ranging baseband of a UWB anchor for game-controller tracking.
It takes 1 GS/s complex samples, two per 500 MHz cycle, finds and
accumulates the preamble, correlates the accumulated symbol with the code
through a memory-based 1,024-point FFT, time-stamps the first path to 1/64
sample, launches transmissions at exact times, computes double-sided
two-way ranging and predicts the range of up to eight controllers at the
host's presentation time. It is Verilog-2005 for ASAP7 at 500 MHz, with a
class-based SystemVerilog testbench. The baseband `sfu_top` is release 1.0.

Beside it stands its first companion block, `sfu_aoa`, which measures the
direction of a controller from the carrier phase difference between two
antennas. It is a block of its own, with its own ports, registers, result
FIFO and file list, so a chip can carry it with the baseband or without it,
and it reuses the baseband's modules by instantiation. The block `sfu_aoa`
is release 1.0.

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

## Angle-of-arrival block

```
 ADC A --> FE --+--> ACQ (correlator, detect, track, drift, rotated marker test)
 ADC B --> FE --+       | period start, slips        | judgments        | frame end
                +--> TAPS (2W + 8 taps) --> XPROD (P, E_A, E_B) --> ANGLE --> HOST
                                                                (CORDIC, table,
                                                                 divider, cal)
 APB4 <--> HOST: registers, code, table, result FIFO, irq
```

- Front end: both antennas through the baseband's capture and DC removal
  (`sfu_fe_dc`) and its timebase (`sfu_fe_timebase`), with the baseband's
  load and snapshot rules.
- Acquisition on antenna A with the baseband's correlator, detector and
  carrier estimate, the window placed 3W/4 samples ahead of the strongest
  chip phase, a drift estimate over K symbols, one-sample slips of the
  window base that leave the sums in place, the marker test rotated back by
  the mean carrier step, and the lost-lock, marker time-out and
  short-preamble exits.
- Tap correlators: W taps per antenna (16 to 64) and four noise taps half a
  symbol away, all finishing in one cycle on one local symbol period, with a
  holding bank and no gap between periods.
- Cross products: P(k), E_A(k) and E_B(k) with a three-multiply complex
  product on a multiplier count derived from N and W, products only for
  periods that acquisition judged, and saturating sums with a sticky flag.
  A build that would need more than four multipliers (N = 256 with W = 64)
  is refused at elaboration.
- Angle: the leading edge of E against the larger of a noise factor and a
  peak fraction, the phase of P by a pipelined CORDIC, the calibration
  offset, a 65-entry table with linear interpolation and a valid span, and
  the squared coherence and power ratio from the block's own divider.
- Host interface: APB4 registers, the code with the baseband's guard, the
  table, the offset, a tag that pairs each result with the baseband's RX
  result, the calibration sequence, a ten-word result FIFO that never stalls
  the receive path and counts its drops, and interrupts. The C register
  header is `sw/sfu_aoa_regs.h`.

The specification of its ports, registers and results is
`doc/aoa_interface.rst`, and `doc/aoa_design.rst` describes its units.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, one folder per unit, `rtl/sfu.f` is the baseband's file list and `rtl/sfu_checkers.f` its bound checkers |
| `rtl/aoa/` | the angle-of-arrival block, with `rtl/aoa.f` its file list and `rtl/aoa/checkers.f` its bound checkers |
| `rtl/include/` | localparam include files |
| `dv/tb/` | top-level environment, model, scoreboard and tests |
| `dv/unit/` | unit testbenches |
| `dv/aoa/tb/`, `dv/aoa/unit/` | the angle-of-arrival block's top-level environment, tests and unit testbenches |
| `dv/models/` | channel, ADC, remote device and pulse shaper models in C |
| `dv/aoa/models/` | reference model of the angle-of-arrival block's results in C |
| `dv/formal/` | SymbiYosys proofs of the correlation engine's schedule and of the angle-of-arrival block's FIFO, tap correlators, cross products and result latency |
| `dv/mutants/` | the mutant table, its draw and run scripts and the equivalence proofs |
| `dv/gl/` | gate-level testbench wrappers |
| `dv/tests/cases/` | test inputs the project generates |
| `dv/tests.txt` | every simulation run of the regression |
| `doc/` | specification and design description |
| `syn/` | timing constraints, the layout flow configuration and its report script |
| `sw/` | C register headers of both blocks |
| `tools/` | tool wrappers; `tools/README.rst` says which tool runs each step |

## Building and testing

The test command is `make check`, which runs lint, the elaboration check,
the register-header check, the model self-test, the formal proofs, the
mutants, coverage and every unit and top-level run, and closes with
`N passed, N failed`. The CI entry `.ci/run` installs what is missing and
calls it. Its jobs follow `nproc`. The last whole run, from a clean clone
with an empty `HOME` on 8 cores, gave 227 passed and 0 failed in 29.2
minutes of wall time and 116.2 CPU-minutes, of which coverage took 400 s,
the mutants 734 s and the proofs 307 s of wall time. That is inside the 180
CPU-minutes that keep a two-core machine within two hours. The previous
whole run, before coverage left out 27 baseband runs that add no point,
took 217 CPU-minutes on a machine shared with a four-thread equivalence
proof.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the baseband's default build and the seven builds of its sweep, and on the angle-of-arrival block's eight accepted builds from its own file list |
| `make elab` | synthesis reads the whole design of each of those builds and refuses latches, loops, undriven and multiply driven nets, and the block's build N = 256, W = 64 must be refused for its multiplier count |
| `make test` | the unit and top-level runs of `dv/tests.txt` of both blocks, directed and constrained-random, in parallel, with the register-header check and the models' self-tests |
| `make test-aoa` | the angle-of-arrival block's top-level runs alone |
| `make formal` | the engine's bank-conflict and pass-order proofs, and the angle block's FIFO, period, sum and latency proofs (`doc/formal.rst`) |
| `make mutants` | the 68 deliberate test bugs of `dv/mutants/mutants.tsv` (38 of the baseband and 30 of the angle-of-arrival block), each on a copy of the tree, and the proofs of those that cannot change an output |
| `make coverage` | line and branch coverage and every covergroup bin of both blocks, each measured on its own runs, with Verilator |
| `make coverage-aoa` | the angle-of-arrival block's share of `make coverage` alone |
| `make accuracy` | the 1,000-exchange range-accuracy target over ten seeds |
| `make accuracy-aoa` | the angle-of-arrival block's 1,000-frame angle-accuracy target over ten seeds |
| `make accuracy-aoa-two-path` | the same frames on the two-path channel, reported without a target |
| `make synth` | synthesis of both blocks' default builds at the slow corner, with the cells and area of each unit (`make synth-top` takes the baseband alone) |
| `make pnr` | for both blocks: synthesis, place and route at the WC and BC corners, the sign-off figures, the routed netlist against the RTL, and the gate-level runs on the synthesized and the routed netlist; each block runs even when the other fails (`make pnr-top` takes the baseband alone) |
| `make equiv` | the synthesized netlist against the RTL |
| `make equiv-routed` | the netlist that the layout started from against the RTL, then the routed netlist against that netlist, register by register |
| `make gl-exchange` | an exchange with a ranging result on the synthesized netlist with the kit's cell models |
| `make gl-reset` | the synthesized netlist started from unknown values, with every control output known after reset |
| `make synth-aoa`, `make pnr-aoa`, `make equiv-aoa`, `make equiv-aoa-routed`, `make gl-aoa`, `make gl-aoa-reset` | the same steps for the angle-of-arrival block at its default build |

The accuracy targets, the synthesis, layout and equivalence targets and the
gate-level targets of both blocks run outside `make check`. Every tool that is not an open
one is called from `tools/`, whose `README.rst` names the tool and version
of each step.

## Measured results

### Ranging baseband

Figures are from the default build (N = 1,024, eight controllers, 20-bit
accumulator) unless a size is given.

| Target | Requirement | Measured | Make target (run) |
|---|---|---|---|
| RMS range error, 1,000 exchanges, 10 dB per-sample SNR, 64 accumulated symbols, ±20 ppm, first path 6 dB below an echo 2 ns later, testbench channel model with a Gaussian chip pulse of σ = 0.5367 ns | ≤ 5 cm | 1.10 cm | `make accuracy` |
| Correlation engine, end of accumulation to last CIR write | ≤ 1,600 cycles | 1,420 cycles | `make test` (`fft_unit_1024`) |
| CIR against a floating-point correlation, 1 to 1,024 accumulated symbols, N = 64 to 1,024, clipped accumulations included | ≥ 45 dB SQNR | ≥ 61.8 dB | `make test` (`fft_unit_*`, `fft_channel_*`) |
| RX timestamp after the last preamble symbol, accumulation ended by the marker | ≤ 3,000 cycles | 2,272 cycles (721 at N = 256, 1,184 at 512) | `make test` (`rx_latency_*`) |
| TX start at the programmed sample and fine-delay code | exact | exact for all 128 lane and fine-code pairs, across a time wrap | `make test` (`tx_exact_default`) |
| Predicted range after the remote timestamps are written, every command of a burst | ≤ 200 cycles | 128 cycles | `make test` (`predict_latency_*`) |
| Line and branch coverage of `rtl/`, covergroup bins | ≥ 90 %, every bin | 99.7 % of 4,210 lines, 99.7 % of 1,277 branches, 493 of 493 covergroup bins and 16 of 16 cover properties | `make coverage` |
| Mutants killed or proved equivalent | every one, at most two waived | 38 rows: 29 killed, 9 proved equivalent, none waived | `make mutants` |
| FFT bank conflicts and pass order | proved at small sizes | bank groups unbounded at N = 64, 128 and 256; pass order bounded (scripted frames to 606, 818 and 1,196 cycles, free inputs to 115 and 78 cycles) | `make formal` |
| Setup at the slow corner, 2.0 ns, synthesis | met | met by 82 ps (layout estimate), worst −45.6 ps before repair | `make synth` |
| Place and route, WC and BC corners | no negative setup or hold slack, every net routed, no DRC | WC setup +84.5 ps and hold +40.6 ps, BC setup +686.5 ps and hold +15.0 ps, no unrouted net, no router DRC | `make pnr` |
| Routed netlist equal to the RTL | proved | proved in two jobs on two threads: the netlist that the layout started from against the RTL in 4 to 5 minutes, with an x of the RTL compared as a value and glitches on clocks and clears not checked, then the routed netlist against that netlist register by register in 10 to 15 s, with the glitch rule on; the 37 macros are compared at their pins | `make pnr` (`make equiv-routed`) |
| Gate level: an exchange with a ranging result, and a start from unknown values | pass | both pass on the synthesized and on the routed netlist of the current RTL | `make pnr` (`make gl-exchange`, `make gl-reset`) |

`make synth` gives 285,546 cells, 68,880 of them registers, and
55,770 µm², with 37 macros (36 register files for the accumulator, the FFT
memory and the code spectrum, and one one-port RAM for the delay buffer).
Its second run keeps the unit borders and builds the units in place, which
gives these figures per unit (289,831 cells in all, area with the macros):

| Unit | Cells | Area (µm²) |
|---|---|---|
| `sfu_fe` | 7,998 | 1,218.4 |
| `sfu_acq` | 57,757 | 16,427.9 |
| `sfu_fft` | 89,243 | 17,621.3 |
| `sfu_fpd` | 35,118 | 5,427.2 |
| `sfu_tsu` | 11,092 | 1,883.6 |
| `sfu_rng` | 21,860 | 3,449.1 |
| `sfu_trk` | 45,990 | 7,014.7 |
| `sfu_host` | 20,760 | 3,065.9 |

The routed block has 340,652 standard cells in 48,567 µm² of cell area and
37 macros in 11,220 µm², in a core of 139,879 µm² (`make pnr`). It was laid
out whole, with hold repaired to a margin of 20 ps (`HOLD_SLACK_MARGIN` in
`syn/config.mk`), because an earlier layout without that margin missed hold
at the fast corner by 2.6 ps. Both blocks are past the 40,000 cells beyond
which the requirements allow a layout at reduced sizes or unit by unit, and
each is laid out whole at its default build, so every unit is laid out at
full size. The layout report (`syn/pnr_report.py`) fails on negative setup
or hold slack at either corner or a corner where nothing is timed, on an
unrouted net, a wiring fault (an open, a dead end or a ring of metal) or a
router DRC violation, on a clock other than `clk` at 2.0 ns, on any port of
the routed netlist but the clock without both a minimum and a maximum delay
on `clk` in the constraints that the timer writes with the final layout
(`rst_n` carries them under its false path), on a macro count other than
the block's, and on a unit with no cells in the routed block. `make synth`
fails on a constraint that synthesis could not apply. From a clean checkout
on 8 cores, `make synth` took 3.4 and 4.2 minutes and `make pnr` 20.5 and
26.7 minutes for both blocks in two runs, with a peak of 6.2 GB.
`tools/logs/signoff.txt` keeps the verdict lines of the later run.

The shared divider pools replaced one divider per slot. Each unit
synthesized alone, the ranging unit went from 23,186 to 21,872 cells and
the tracker from 44,697 to 45,762 cells. The pool saved about 4,600 cells in
the tracker and let it drop from 12 slots to 8, but the operand copies and
narrower digit products that the tracker loop then needed to meet the clock
took about 5,700 back.

### Angle-of-arrival block

Figures are from the default build (N = 1,024, W = 32, an eight-entry FIFO)
unless a size is given.

| Target | Requirement | Measured | Make target (run) |
|---|---|---|---|
| RMS angle error after calibration, 1,000 frames, line of sight, 10 dB per-sample SNR, ±20 ppm, azimuth within ±60° | ≤ 2° | 0.049° RMS, worst 0.213°, 1,000 of 1,000 frames `OK` | `make accuracy-aoa` |
| Angle error, the same frames with the first path 6 dB below a reflection 2 ns later and 40° away | reported | 0.291° RMS, worst 1.191°, 1,000 of 1,000 frames `OK` | `make accuracy-aoa-two-path` |
| Result in the FIFO after the end of the marker symbol, every frame of every run | ≤ 600 cycles | worst 406 cycles (N = 1,024, W = 64), 381 at W = 32, 335 at N = 512 and W = 64, 201 at N = 256 | `make test-aoa` (every run, `aoa_latency_*`) |
| Every result field against the reference model, DC removal bypassed | bit-exact | bit-exact in every frame of the 43 top-level runs that bypass it | `make test-aoa` |
| Builds accepted and refused | N = 256, 512, 1,024, W = 16 to 64, refused where more than four multipliers are needed | eight builds lint and elaborate, N = 256 with W = 64 is refused for its multiplier count | `make lint`, `make elab` |
| Setup at the slow corner, 2.0 ns, synthesis | met | met by 5 ps (layout estimate), worst −102.5 ps before repair, and by 12 ps in the run that keeps the unit borders | `make synth-aoa` |
| Place and route, WC and BC corners | no negative setup or hold slack, every net routed, no DRC | WC setup +447.9 ps and hold +48.2 ps, BC setup +860.9 ps and hold +15.4 ps, no unrouted net, no router DRC | `make pnr-aoa` |
| Synthesized and routed netlists equal to the RTL, x compared as a value | proved | the synthesized netlist proved against the RTL in 81 to 112 s on two threads, and the routed netlist against it register by register in 6 to 7 s, with the glitch rule on | `make equiv-aoa`, `make pnr-aoa` (`make equiv-aoa-routed`) |
| Gate level: one frame, and a start from unknown values | pass | both pass on the synthesized and on the routed netlist | `make pnr` (`make gl-aoa`, `make gl-aoa-reset`) |
| Line and branch coverage of `rtl/aoa/`, covergroup bins | ≥ 90 %, every bin | 100 % of 1,425 lines, 100 % of 485 branches, 104 of 107 covergroup bins and 18 of 19 cover properties, the four misses impossible, with their reasons in `doc/coverage.rst` | `make coverage` (`make coverage-aoa` alone) |
| Result FIFO keeps order, delivers each kept entry once and counts every drop | proved at N = 256, W = 16 | unbounded at depths 2 and 4 | `make formal` |
| A slip moves the window base by exactly one sample and never moves a sum | proved at N = 256, W = 16 | base step and adder terms unbounded, adder runs to 262 cycles (two periods) and unbounded from one start with `FORMAL_ALL=1`, cross-product rings to 240 cycles, sums to 240 cycles at fixed values | `make formal` |
| Result after the marker period's close, N = 256, W = 16 | proved within a bound | 188 cycles with a path, 136 without, in three links: close 3 cycles after the last sample (unbounded), close to done 109 (to 240 cycles), done to push 79 or 27 (to 100 cycles) | `make formal` |
| The block's mutants killed or proved equivalent | every one, at most two waived | 30 rows (m41 to m70): 23 killed, 7 proved equivalent, none waived | `make mutants` (`run.py --units aoa`) |

Each angle run first calibrates the block on 16 line-of-sight frames at
0° with the run's chain phase, and its frames then use the offset that the
calibration wrote, which was within 12 units (0.07° of phase) of the chain
phase in every run. The clock offset is drawn per frame, uniform over
±20 ppm with each limit one time in twenty. A preamble of 70 symbols gave
66 or 67 summed periods, two or three more than the 64 of the target, because
the block sums every period from detection to the marker and has no count
of its own to stop at. DC removal is on at its reset shift of 10, with
ADC offsets of 3 LSB. The two-path runs calibrate on the line of sight as
well.

`make synth-aoa` gives 134,818 cells, 37,651 of them registers, and
22,490 µm², with no macro. The run that keeps the unit borders gives:

| Unit | Cells | Area (µm²) |
|---|---|---|
| `sfu_aoa_fe` | 3,341 | 527.7 |
| `sfu_aoa_acq` | 52,845 | 9,360.5 |
| `sfu_aoa_taps` | 23,479 | 3,851.5 |
| `sfu_aoa_xprod` | 22,363 | 3,527.2 |
| `sfu_aoa_angle` | 17,041 | 2,707.1 |
| `sfu_aoa_host` | 18,990 | 2,895.6 |

The routed block has 155,131 standard cells in 23,908 µm², in a core of
56,133 µm² (`make pnr-aoa`), laid out whole with hold repaired to the same
20 ps margin as the baseband. `tools/logs/aoa_signoff.txt` keeps the verdict
lines of that run.

## Known issues

Ranging baseband:

- Synthesis meets 2.0 ns by 82 ps by its layout estimate, short of the
  200 ps that was aimed for to leave room for layout (`make synth`), and
  the routed block closes with 84.5 ps at the slow corner (`make pnr`).
  The latest paths of this build by the estimate are the fan-out of the
  detector's interpolator valid flag and edge index into its coefficient
  rows and sample registers (82 to 102 ps) and acquisition's b0 time
  (109 ps); before repair the tracker's rate adder misses by 45.6 ps. For
  release 1.0 the front end's DC loop, the derotator's high partial
  products, the transmit flags at `prdata` and the result FIFO's writes
  were also under 200 ps. The figures move by 50 to 100 ps from one build
  to the next.
- Hold at the fast corner after layout is +15.0 ps (`make pnr`), with hold
  repaired to a 20 ps margin. Without the margin an earlier build ended at
  −2.6 ps, on the write data of a code-spectrum register file.
- The equivalence job of the synthesized netlist against the RTL runs with
  the checker's glitch rule on clocks and clears (`control_rule`) turned
  off. With it on, the checker finds no partner of its own for the flop of
  the reset synchronizer, which drives the clears, and gives no answer;
  that held when it was tried again, also with plain controls and the
  synchronizers kept registered. Glitches on the clock and the synchronized
  reset that synthesis could add are therefore not checked. The job of the
  routed netlist against the synthesized one runs with the rule on. An x of
  the RTL is compared as a value: the RTL reads no array or vector past its
  end.
- The routed netlist is proved against the RTL in two jobs, through the
  synthesized netlist that the layout started from, because the router's
  timing repair rebuilds cones of logic that the synthesis stages no longer
  guide. In one job the routed baseband took 33 minutes on four threads and
  ran out of its 7,200 s budget on two.
- A wrong netlist does not always end its equivalence job with a
  counterexample. In faulted copies of the angle block's netlists, an AND
  made an OR in the synthesized netlist ended the job against the RTL as no
  answer after 24 minutes, and an observable flip-flop tied low in the
  routed netlist ended the job against the synthesized one as no answer
  after 6 minutes. Both fail the step, as every outcome but a proof does.
- The layout report's cells per unit count the cells whose names carry the
  unit's instance name, mostly registers, because synthesis names most
  gates by number. They show that each unit is in the layout, not its size,
  which `make synth` gives. The report checks that each port has a minimum
  and a maximum delay, not their values, which the constraint files set.
  The router's DRC count is taken after detailed routing, and no DRC runs
  after the fill cells are placed.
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
- `make coverage` builds only the parameter sets that reach a point no
  other set reaches (three top-level sets and nine unit runs of the
  baseband, 14 builds of the angle-of-arrival block), and
  `python3 dv/scripts/coverage.py --all` builds every set. Within the
  kept baseband builds, 27 runs that together reach no point the others
  miss, `random_default` among them, are made only with `--all`. The step
  then takes about 74 CPU-minutes (29.3 for the baseband with
  `--block sfu`, and 44.5 for the angle-of-arrival block in the last whole
  `make coverage`), and 400 s of wall time on 8 jobs in the last CI run.
  Five of the
  block's builds exist only to hit the N × W cells of its build
  covergroup, at about 11 CPU-minutes. Runs in the coverage simulator get twice the wall-clock
  limit of their list line, because `random_default` once reached that
  limit on a busy machine.
- The baseband's coverage figure counts the flop branch of the RAM
  wrappers, not the macro branch that synthesis, layout and equivalence
  build. The two runs with `SFU_ASAP7_MACROS` and the macro models
  (`fe_unit_macros` and `exchange_basic_default_macros`) run in the
  regression, but the coverage step builds them only with `--all`, because
  the top-level build alone takes about 3.4 CPU-minutes there. Measured
  alone, they covered every line and branch of both wrappers in their
  builds. The macro models were also faulted by hand in a scratch copy:
  `exchange_basic_default_macros` failed when any macro group read x, zero
  or the word at the next address, but not when the engine memory, the
  code spectrum or the delay buffer returned every bit inverted or one low
  bit flipped, because that test checks timestamps and ranges and not the
  CIR samples.
- The timestamp unit holds one frame at a time. If acquisition finished a
  new frame while the previous one was still in the detector, the unit
  would restart its wait for the new frame, the old path would go out with
  the new frame's base and tag, and the readout's hand-over claim of the
  old frame would hold the code guard until a receive-path reset or
  `CIR_CAPTURE` cleared. We reasoned that no frame can do this: a new
  search needs two detection windows after `acq_frame_done`, then at
  least one estimate symbol, one accumulated symbol, the marker symbol and
  the marker's decision, over 800 cycles at N = 256, while the previous
  frame's RX result comes about 530 cycles after its `acq_frame_done` at
  N = 256 and 1,700 at N = 1,024 (from the `rx_latency_*` figures). No run
  or proof checks it.
- At N = 256 with the acquisition bench's noise raised to the level of
  `acq_n1024_long` (`+NOISE=25`), one of ten long frames lost lock around
  symbol 670, which the lost-lock rule allows at a quarter of the chips per
  symbol. `acq_n256_long` runs at the bench's default noise.

Angle-of-arrival block:

- A detection on noise, or on a sidelobe of the preamble's first partial
  symbol, can start a frame at a chip phase away from the path. Lock is then
  lost within two symbols, the block pushes a `LOST_LOCK` entry, and the
  search that follows finds the frame and ends it normally with three or
  four fewer summed symbols. The specification's rules allow this. It was
  seen once, in the coverage simulator's draws of `aoa_random_n256_w16`
  (M = 2, factor 3.125, 20 dB, a 19-symbol preamble). The top-level
  scoreboard accepts one such entry ahead of a frame when it is pushed
  within M + 4 symbols of the frame's start, and the acquisition bench
  repeats the case with a two-symbol burst of the code ahead of a frame
  (`false_start`, in every `aoa_acq_*` run). The random draws of the
  top-level runs, changed since, no longer give a false start in either
  simulator.
- The testbench checks the drift d against the block's own estimate
  repeated on the frame's noiseless antenna-A samples, which carries the
  multipath term (up to about 13,000 units of 2^-24 sample with two paths),
  within six standard deviations of the spread that the noise gives
  (`doc/aoa_testplan.rst`). The symbols the estimate uses are inferred from
  its latency, and the wider range for a tracker that switches chip phase
  during the estimate was never needed in any run.
- With DC removal on, the reference model bounds every field over the whole
  box of DC estimates that a freeze anywhere in the allowed window could
  leave, exactly where the box holds up to 2^20 points, which held in every
  frame of the runs. Larger boxes (a DC shift below about 5) fall back to
  interval bounds that are sound but loose. The box assumes that the model's
  estimate tracks the block's within a quarter step.
- The reference model's self-test checks the specified CORDIC against atan2
  within 2 LSB of the 16-bit phase, and the specified arithmetic misses that
  by up to 4.93 LSB (0.027 degrees) over every normalized input. The check
  reports itself as a known issue on every run and does not fail the step.
- Synthesis meets 2.0 ns by 5 ps by its layout estimate (`make synth-aoa`),
  and by 12 ps in the run that keeps the unit borders. The long adds and
  products of the angle unit are split, and synthesized alone that unit
  meets the clock by 253 ps. The worst paths of the block now lie in the DC
  removal that the front end takes from the baseband (`sfu_fe_dc`, from its
  coarse shift to its estimate), behind the fan-out of the tap unit's
  `taps_fresh_s2` to every hold adder, and in the cross products' floor sum
  and multiplier. Synthesis spends spare time on area, so which of them is
  worst changes from one build to the next. The routed block closes with
  +447.9 ps at the slow corner (`make pnr-aoa`).
- Hold at the fast corner after layout is +15.4 ps (`make pnr-aoa`), under
  the 20 ps margin that the hold repair aims for.
- The window's aligned position lies on the chip grid, so a single path
  sits 0 to 3 samples late in the window, to the nearest sample, and the
  window lags a drifting path by up to half a sample between slips. Its
  first-path tap lies between 3W/4 − 2 and 3W/4 + 4 (3W/4 − 1 and up with
  the testbench's Gaussian pulse), because the leading edge of E lies up to
  about 1.5 samples before the peak of a 500 MHz pulse. At W = 16 a
  reflection more than about W/4 − 4 samples after the first path then
  falls outside the window.
- The reference model takes the base time, S, d and s_e from the block's
  own entry, so the testbench checks those four against bounds (the
  first-path tap within the placement above, d as described above, S and
  s_e against the preamble and K), not bit-exactly.
- The accuracy runs sum 66 or 67 periods rather than the 64 of the target,
  because the block sums every period from detection to the marker.
- A tap wraps in one input case only, a code whose nonzero chips are all −1
  met by samples all at −512, which no usable code gives.
- The block's job of the synthesized netlist against the RTL runs with the
  checker's glitch rule on clocks and clears off, and its job of the routed
  netlist against the synthesized one with the rule on, as the baseband's
  do.
- The tap-placement check of the top-level scoreboard allows the first-path
  tap to lie at most 1.5 samples before the truth. The leading-edge rule can
  take a tap just past that when E barely crosses the threshold (1.52 in
  one accuracy frame, matching the model), so the accuracy test checks the
  angle alone against the channel. The scoreboard also bounds the tap from
  3W/4 − 1 to 3W/4 + 4, which holds for the testbench's Gaussian pulse. A
  500 MHz pulse can give 3W/4 − 2, which the scoreboard would flag.
- The angle block's proofs run at N = 256 and W = 16 only. The adder runs,
  the cross products and the angle unit are proved to a bound (262, 240 and
  100 cycles), the sums only at fixed tap values and the shortest spacing of
  closes, and the proof from done to the push assumes the gap between
  frames that acquisition keeps (`doc/formal.rst`). The holding bank's
  stillness between closes is checked in simulation only, and a drop count
  that wrapped instead of saturating would pass the FIFO proof.
