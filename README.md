# Megrez-FEC

Megrez-FEC is an eight-stream forward-error-correction engine for DVB-S2,
DVB-T2 and DVB-C2. It turns equalized cells into corrected baseband frames:
soft demapping, bit deinterleaving, a 360-lane layered min-sum LDPC decoder
for 64,800- and 16,200-bit frames and a parallel BCH decoder. The same RTL
gives a large build (360 lanes, eight streams, six normal slots) and a small
build (90 lanes, two streams, three slots), both for a 450 MHz core clock on
ASAP7 with a 225 MHz satellite port clock.

```
 satellite AXI4-Stream ─► cellin ─┐
 AXI4 read (rings)     ─► cellin ─┴► demap ─► bitdi ─► pool ◄──────────┐
                                                        │ first touch  │ hard decisions
 AXI4-Lite ─► regs (codes, tables, contexts)            ▼              │
                                                seq ─► ldpc ───────────┘
                                                        │
                                   AXI4 write ◄─ out ◄─ bch
```

## Layout

| folder | contents |
| --- | --- |
| `rtl/` | SystemVerilog, one folder a unit; `mgz_large.f` and `mgz_small.f` list each build, `sim_checkers.f` the bound assertion checkers |
| `dv/` | reference model (`dv/model`), top-level testbench (`dv/tb`), unit benches (`dv/unit`), test inputs (`dv/tests/cases`), mutant table (`dv/mutants`) |
| `doc/` | specification in reStructuredText: `interface.rst` for ports, registers and memory formats, `datapath.rst` for the arithmetic, `known_issues.rst` |
| `include/` | C register header `mgz_regs.h` |
| `syn/` | timing constraints and the layout flow's settings |
| `tools/` | the tool-specific make files and scripts, see `tools/README.rst` |

## Use

```
make lint      # Verible format check, Verilator -Wall and slang on both builds and their checkers
make format    # format every SystemVerilog file with rtl/lint/verible_format.flags
make test      # model self-tests, unit benches and top-level tests
make elab      # synthesis-tool check for latches, loops and undriven nets
make mutants   # deliberate test bugs of dv/mutants/mutants.tsv, each in its own copy
make formal    # SymbiYosys proofs at small sizes
make coverage  # Verilator line, branch and cover-point coverage of the RTL
make synth     # synthesis of both whole builds and every unit
make pnr       # layout, signoff figures and equivalence of every layout run
make gate-reset      # synthesized small build from unknown state, control outputs known after reset
make test-verilator  # one frame test on a Verilator build of the small top
```

`make test` is the test command. It ends with one line `N passed, N failed`.
Tests that fail and are listed in `doc/known_issues.rst` do not fail the run.
CI runs `.ci/run`, which installs the Python packages (NumPy, galois 0.4.11,
pytest) and runs lint, test, elab, the mutants, the proofs, the Verilator
frame test and coverage side by side on every core. Its steps and times are
given in `doc/verification.rst`. `make pnr` runs outside CI.

## Release 1.1

This is release 1.1. It is release 1.0 with the first of the requirements'
later work added, the two-dimensional demapping of rotated constellations.
Its VERSION register (0x01C) reads 0x00010100 (`doc/interface.rst`,
`include/mgz_regs.h`). It contains every feature of the list below in both
builds, with the results that follow.

It does not contain the rest of the requirements' later work: a hardware
time and cell deinterleaver over an
LPDDR interface (built and tested as a unit, not yet connected), a second 360-lane core with per-stream completion
reordering, baseband descrambling and mode adaptation to transport-stream
and GSE output, and iterative demapping with decoder feedback. Column-row
deinterleaving with parity reordering is served for the DVB-S2 shapes only.
Two column-row frames of different column counts on the two lanes at once
can lose a chunk of the satellite lane's frame without an error (known
issues, Failing tests).
The codes and tables are the team's own and make no claim of conformance.
The targets that it misses and its known weaknesses are listed in
`doc/known_issues.rst`.

## Features

Working, and checked bit for bit against the reference model or an
independent implementation in the unit benches and in the top-level tests of
both builds:

- memory frames from per-stream descriptor rings and satellite frames through
  the asynchronous cell port, both lanes at once, with whole-frame drops by
  cause and the frame index spent for every loss, and the next memory frame's
  header and tables read ahead while the current frame streams;
- one cell a cycle into the demapper and the bit deinterleaver for the whole
  of every frame, normal or short, on both lanes at once: a first-touch run of
  the decoder reads the pool once, the chunk queue holds 64 chunks and holds
  back first touches from 48 on, a lane's parity drain goes first once its
  next frame has started, an abort behind a drain waits in a spare closer, and
  the demapper takes header and table beats only once its queue has caught
  up, so the stalls behind the pool and behind column-row headers are given
  back between frames;
- demapping of QPSK, 8PSK, 16APSK and 32APSK by exhaustive search over loaded
  points and of square QAM from 16 to 4096 points, with channel-state and
  noise weighting and 6-bit symmetric saturation, in normal and short frames;
- rotated QPSK, 16-QAM, 64-QAM and 256-QAM on memory frames (table-set
  class 2): the memory lane undoes the cyclic Q delay, pairing each cell with
  the next cell's Q component and weight and the last with the first, and the
  demapper computes exact max-log LLRs over the whole rotated lattice, with
  each component's weight inside the metric, from row and column minima
  found against shared thresholds, at one cell a cycle and with the same
  latency as every other class; a satellite frame of a rotated table set and
  a basis whose points leave the signed 12-bit range end with a TABLE error;
- sequential and column-row bit deinterleaving with twist, demultiplexing and
  strided parity reordering (DVB-S2 shapes), with the parity tiles in a banked
  row store of whole-word RAMs and a parity word queue for each stream, so
  that a column-row frame streams at once behind a frame whose last parity
  bands are still read;
- layered normalized and offset min-sum over 360-lane circulants (90 lanes
  and a four-word shift in the small build), repeated groups, the staircase
  circulant, early termination with a speculative next iteration and squash
  (no write of a squashed circulant reaches the APP memory or the pool, which
  the decoder's bound checker asserts in every simulation), iteration cap and
  budget, table-error checks and bypass;
- BCH over GF(2^16) and GF(2^14) with up to 12 errors, including exactly t and
  t + 1 errors at the first and last positions;
- the pool with slot quotas and short subslots beside normal frames,
  per-stream output order and output records with status words;
- the C register header, whose every define is checked against the
  testbench's register map (``make test-header``);
- the register map, shadow banks with refusal of writes in use, code slots
  rewritten while frames flow, pause and flush, readback of any pool slot,
  statistics, interrupt coalescing by count and timeout, and the error
  interrupt with its cause register;
- the converged frames of ``modes_parity`` (nine frames of seven team codes)
  satisfy all parity checks of their code, checked with galois on the words
  read back from the pool;
- all streams and both lanes at full offered load with hard frames, so that
  the pool fills, satellite frames are dropped for want of a slot and memory
  frames wait, with every drop counted by cause and no frame lost,
  duplicated or reordered (``random_full``);
- RAM wrappers with the PDK macros' own read contract, widened by a hold
  register or a write bypass only in the instances whose consumer needs it;
  outside its contract a wrapper gives unknown read data in simulation in
  both mappings, and a bound checker asserts that no other instance reads
  the word being written (``make test-ram``, ``make test-top-macros``).

What is not built or not yet checked is listed in `doc/known_issues.rst`.

## Results

Each figure was measured by the make target beside it. `TB_CONFIG=large` runs
a top-level test in the large build.

| figure | target | measured | make target |
| --- | --- | --- | --- |
| circulant issue share at the top level, 40 back-to-back 4096-QAM normal rate-3/4 memory frames (11.8 and 11.9 iterations a frame) on every stream | at least 92% | 99.54% large, 99.76% small | `make test-top-throughput` |
| hazard stalls at the top level, two frames of every team code | at most 8% | at most 0.99% large, 0.68% small (short rate 1/4) | `make test-top-hazard_share` |
| circulant issue share, 40 back-to-back normal rate-3/4 frames, decoder alone | at least 92% | 99.73% large, 99.86% small | `make test-decoder-issue` |
| hazard stalls, every team code, decoder alone | at most 8% | at most 0.90% large, 0.54% small | `make test-decoder-hazard` |
| cells refused at the demapper input inside a frame, every modulation on both lanes | none | none in either build | `make test-top-input_rate` |
| cells refused at the bit deinterleaver input inside a frame, same run | none | none in either build | `make test-top-input_rate` |
| cells refused at the demapper and bit deinterleaver inputs, nine back-to-back memory frames with column-row frames behind frames still being read; gap between frames, and the first cell of a frame held by the stream's slot quota after room returns | none; 65 header and table cycles between frames | none in either build; gaps of 65 to 71 cycles over 8 frames large and over 4 frames small, whose other 4 are held by the quota and start 89 cycles after room returns, within the test's bound of 93 (see the known issues) | `make test-top-input_rate_memory` |
| cells refused at the demapper input inside a frame, rotated frames of every size on the memory lane while the satellite lane is busy | none | none in either build | `make test-top-input_rate_rotated` |
| cells refused at the demapper and bit deinterleaver inputs inside a frame, 53 short frames on every stream of the build: square QPSK to 4096-QAM, 8PSK to 32APSK and the four rotated sizes on the memory lane, the nine satellite modulations back to back at one cell a satellite cycle | none | none in either build (header and table beats refused between frames: 110 at each input) | `make test-top-input_rate_short` |
| cells refused at the demapper and bit deinterleaver inputs inside a frame, short 4096-QAM frames of one pass each (CAP 1 or bypass) back to back on the memory lane, filling quarters of normal slots whose other quarters are being decoded, while the satellite port sends at one cell a satellite cycle: 56 frames small (two cases of 28, the memory stream capped in one and in bypass in the other), 48 large | none | none in either build (659 cycles of chunk backpressure from the pool large, 36 and 45 small) | `make test-top-input_rate_onepass` |
| defines of the C register header equal to the testbench's register map, written from `doc/interface.rst` | every define | 308 of 308 | `make test-header` |
| rotated raw bit metrics of the model by the row and column method against every point's full metric, random and extreme cells, weights and bases | equal bit for bit | equal | `make model-test` |
| cells refused by the demapper and bit deinterleaver at full pool rate, QPSK to 4096-QAM, 8PSK to 32APSK and rotated QPSK to 256-QAM (SHIFT 0 and 63, noise scale 65,535 among them), whole frames, column-row frames back to back; every LLR equal to the bench's reference | none | none, 65 runs | `make sim-inpath` |
| idle cycles at the demapper input between back-to-back memory frames, fixed memory latency | none | none (the next frame's header and 64 table words fill the 65 cycles between frames) | `make test-cellin` |
| loss against floating-point sum-product at 10% FER, 500 frames a point, 50 iterations (reference model) | at most 0.3 dB | 0.09 dB short 1/2, 0.03 dB short 9/10 | `make accuracy` |
| worst setup slack at 2,222 ps, synthesis estimate at the slow corner, whole large build | 0 ps or more | +13 ps | `make synth-top` |
| the same, whole small build | 0 ps or more | +5 ps | `make synth-top-small` |
| worst setup slack at 2,222 ps with ideal clocks, whole large build | 0 ps or more | -85 ps (missed, see the known issues) | `make synth-top` |
| the same, whole small build | 0 ps or more | +14 ps (not firm, see the known issues) | `make synth-top-small` |
| line and branch coverage of the RTL, bound checkers, macro models and elaboration-only functions excluded | 90% | 99.6% lines, 99.1% branches (the time deinterleaver's unit included); every cover point of the test plan hit | `make coverage` |
| wall time of the whole CI run on a clean clone, confined to two cores, empty home directory | at most 80 minutes, aim 30 | 98.7 minutes, passed (limit and aim missed, see the known issues) | `.ci/run` |

### Rotated 16-QAM on a fading channel

`make model-rotation-fer` runs the bit-exact model (demapper, bit
deinterleaver and decoder with a cap of 50, no BCH) on the team's short
rate-1/2 code with 16-QAM, 400 frames a point, on a channel that fades every
cell independently (Rayleigh amplitude known to the receiver as the cell's
weight) and erases a share of the cells. A rotated frame is sent with the Q
delay, so the two components of one point fade and are erased apart. The
Es/N0 at a frame error rate of 10%, interpolated between the measured points
(`dv/model/README.md` has the points and what the channel leaves out):

| cells erased | square QAM (class 1) | class 2, no rotation | class 2, rotated by 16.8 degrees |
| --- | --- | --- | --- |
| 15% | 9.32 dB | 9.25 dB | 9.78 dB |
| 45% | 18.54 dB | 18.51 dB | 17.10 dB |

With 45% of the cells erased the rotation gains about 1.4 dB. With 15% it
costs about 0.5 dB at this low code rate, where the code restores the erased
bits of square QAM by itself.

### Synthesis

Synthesis of each unit at the slow corner with a 2,222 ps clock. Area is the
cells' area, with the PDK macros' area in parentheses where the unit has
them. The estimate is the synthesis tool's estimate of the laid-out block
(wires, clock tree and port buffers), and the ideal-clock figure is the
netlist's slack with ideal clocks and fan-out wire loads, before any repair.

| unit | cells | flops | area (um^2) | slack, estimate (ps) | slack, ideal clock (ps) | make target |
| --- | --- | --- | --- | --- | --- | --- |
| registers | 68,247 | 15,511 | 53,029 (41,508) | +17 | +117 | `make synth-regs` |
| cell input | 15,100 | 3,312 | 17,445 (15,135) | +32 | +102 | `make synth-cellin` |
| demapper | 225,013 | 39,841 | 31,785 | +45 | +150 | `make synth-demap` |
| bit deinterleaver | 218,890 | 52,430 | 51,830 (20,410) | +84 | +108 | `make synth-bitdi` |
| pool | 53,241 | 10,132 | 226,597 (218,775) | +32 | -62 | `make synth-pool` |
| sequencer | 11,681 | 2,337 | 1,821 | +14 | +78 | `make synth-seq` |
| LDPC core | 334,107 | 42,910 | 180,860 (137,200) | +13 | +92 | `make synth-ldpc` |
| BCH decoder | 181,235 | 10,544 | 24,854 | +4 | +163 | `make synth-bch` |
| output | 9,221 | 1,390 | 1,264 | +110 | +205 | `make synth-out` |
| whole large build | 1,112,048 | 179,834 | 589,159 (433,028) | +13 | -85 | `make synth-top` |
| whole small build | 782,412 | 144,029 | 426,524 (314,403) | +5 | +14 | `make synth-top-small` |

Every row comes from a run on the final RTL with the constraints of
`syn/mgz.sdc`. The rows of the cell input, demapper, bit deinterleaver,
sequencer, BCH decoder and output unit are the synthesis steps of their
layout runs (`make pnr-<unit>`, the same script and settings as `make
synth-<unit>`), the others runs of the make target given. In the unit runs every port between
units carries the share of the cycle that `syn/mgz.sdc` gives its
connection (doc/architecture.rst, Port budgets), so that the shares of a
path from a register of one unit to a register of another add up to one
period, and the block's own ports keep 30% of the cycle for the far side.
Port delays count from a virtual clock at the registers. Every unit and
both whole builds meet the clock at the estimate. With ideal clocks every
unit but the pool, which misses on the cell input's frame request, and the
whole small build meet it, and the whole large build misses by 85 ps on a
path from the cell input's admission into the register block's MODCOD map.
Those misses, and how far such figures move between runs, are listed in
`doc/known_issues.rst`.
The rotated class doubles the demapper (107,020 cells and 20,871 flops
before it). The 64-entry chunk queue moved the bit deinterleaver's chunk
queue from flops into three register-file macros.

### Layout

`make pnr` lays out the small build whole and the large build unit by unit.
Each of the nine units is laid out alone in its
large-build configuration (`make pnr-<unit>`, for example `make pnr-out`),
and the small build as one block (`make pnr-small`). Every run uses the same
flow settings (`syn/config.mk`) and constraints (`syn/mgz.sdc`): the core
clock at 2,222 ps, the satellite clock at 4,444 ps, and on every port
between units the share of the cycle that its connection is given
(doc/architecture.rst, Port budgets), with 1% of the period as the hold
figure that both sides assume. Because the shares of every path between
two units' registers add up to one period, the unit runs together bound
the large build's paths across unit boundaries. The block's own ports keep
30% (maximum) and 5% (minimum) of the period for the far side. The port
delays count from the clock at one of the block's registers, so that a
neighbouring unit on the same clock tree is modelled with the same tree
latency. Setup and hold are
timed at the slow (WC) and fast (BC) corners. A run passes with every net
routed, no DRC violation left by the router, no negative slack at either
corner and the routed netlist proved equal to the RTL.

Each run's core area is sized for 45% utilization, the BCH decoder's for 25%
and those of the LDPC core and the whole small build for 35% with 6 um
halos around their macros (`syn/config.mk`). A run keeps its reports, its
routed netlist and its equivalence result, and removes the databases of its
stages once its figures are read (`PNR_KEEP_DATABASES=1` keeps them). The
whole small build needs up to 13 GB of memory, so `make pnr` lays it out
alone on six cores and then the units three at a time, three threads each.

Slacks are the worst over each corner's paths, in ps. Every row comes from
a run of its own make target on the final RTL and constraints (two to four
threads each, side by side with other work). "x as
any value" marks a check in which a value that the RTL leaves open (x) could
take any value (see the known issues).

| run | cells | macros | area (um^2) | utilization | setup WNS / TNS, WC | hold WNS / TNS, WC | setup WNS / TNS, BC | hold WNS / TNS, BC | unrouted nets | DRC | equivalence | make target |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| output | 11,804 | 0 | 1,435 | 51.5% | +239 / 0 | +24 / 0 | +348 / 0 | +17 / 0 | 0 | 0 | equal | `make pnr-out` |
| sequencer | 13,082 | 0 | 1,889 | 47.6% | +101 / 0 | +20 / 0 | +394 / 0 | +16 / 0 | 0 | 0 | equal | `make pnr-seq` |
| cell input | 35,075 | 66 | 18,748 | 47.6% | +68 / 0 | +22 / 0 | +152 / 0 | +19 / 0 | 0 | 0 | equal, x as any value | `make pnr-cellin` |
| registers | 101,254 | 72 | 55,316 | 46.5% | +50 / 0 | +22 / 0 | +183 / 0 | +17 / 0 | 0 | 0 | equal, x as any value | `make pnr-regs` |
| demapper | 248,419 | 0 | 33,247 | 47.1% | +300 / 0 | +27 / 0 | +379 / 0 | +21 / 0 | 0 | 0 | equal, x as any value | `make pnr-demap` |
| BCH decoder | 253,668 | 0 | 29,505 | 29.7% | +338 / 0 | +17 / 0 | +529 / 0 | +15 / 0 | 0 | 0 | equal, x as any value | `make pnr-bch` |
| pool | 168,446 | 414 | 237,216 | 46.2% | +95 / 0 | +16 / 0 | +225 / 0 | +27 / 0 | 0 | 0 | equal, x as any value | `make pnr-pool` |
| bit deinterleaver | 255,156 | 89 | 54,470 | 47.0% | +431 / 0 | +53 / 0 | +588 / 0 | +21 / 0 | 0 | 0 | equal, x as any value | `make pnr-bitdi` |
| LDPC core | 622,180 | 679 | 202,369 | 38.1% | +113 / 0 | +47 / 0 | +216 / 0 | +22 / 0 | 0 | 0 | equal, x as any value | `make pnr-ldpc` |
| whole small build | 1,250,003 | 992 | 456,546 | 36.9% | +122 / 0 | +42 / 0 | +655 / 0 | +15 / 0 | 0 | 0 | equal, x as any value | `make pnr-small` |

### Time and cell deinterleaver, as a unit

The time and cell deinterleaver (`rtl/tdi`, specified in `doc/tdi.rst`) is
built and tested on its own, with an LPDDR model behind its AXI4 master
port, and is not yet connected to either build (see the known issues). Its
unit bench runs 42 tests at eight and at two streams against the model's
transmitter and deinterleaver.

| figure | target | measured | make target |
| --- | --- | --- | --- |
| cells a cycle to the lane, one stream alone with TI blocks waiting, pool room and the lane ready, over 40 FEC blocks | at least 0.8, and one a cycle inside each FEC block | 0.999 (normal, 8,100 cells) and 0.994 (short, 2,025 cells), one a cycle inside every FEC block | `make test-tdi` |
| cells a cycle, TI blocks of one FEC block with COLS = 1 | the system port's rate | 0.999 over 8 TI blocks | `make test-tdi` |
| LPDDR bytes written and read a cell at B = 16, 8 and 4, every burst whole and aligned | the model's | equal to the model's, for example 4.03 and 4.03 (B = 16), 4.04 and 4.84 (B = 8), 4.03 and 6.45 (B = 4, the minimum TI buffer of 2,245,632 bytes) | `make test-tdi` |
| worst setup slack at 2,222 ps, synthesis estimate, slow corner | 0 ps or more | +58 ps (83,469 cells, 20,328 flops, 256 macros, 130,536 um^2 of which 117,414 in macros) | `make pnr-tdi` (its synthesis step, the script of `make synth-tdi`) |
| the same with ideal clocks | 0 ps or more | +7 ps (not firm, see the known issues) | `make pnr-tdi` (its synthesis step) |
| layout: cells, utilization, setup and hold WNS at WC and BC, unrouted nets, DRC, equivalence | every criterion of the layout runs | 144,507 cells, 46.1%, WC +267 / +33, BC +689 / +14, 0, 0, equal, x as any value | `make pnr-tdi` |

### Iterations the core leaves

At 450 MHz the large core makes 360 x 450 MHz = 162 billion edge updates a
second. With one cell entering a cycle, a normal frame from memory takes
64,800 / b cycles for its cells and 65 for its header and table words, and an
iteration of a team code takes as many cycles as the code has circulants (540
for rate 9/10, 630 for rates 1/2 and 3/4, 792 for rate 3/5, from `make
model-codes`). At the issue share of 99.54% measured at the top level (`make
test-top-throughput TB_CONFIG=large`) this leaves, on average per frame:

| modulation | cycles a frame | rate 3/5 | rates 1/2, 3/4 | rate 9/10 |
| --- | --- | --- | --- | --- |
| QPSK | 32,465 | 40.8 | 51.3 | 59.8 |
| 8PSK | 21,665 | 27.2 | 34.2 | 39.9 |
| 16APSK, 16-QAM | 16,265 | 20.4 | 25.7 | 30.0 |
| 32APSK | 13,025 | 16.4 | 20.6 | 24.0 |
| 64-QAM | 10,865 | 13.7 | 17.2 | 20.0 |
| 256-QAM | 8,165 | 10.3 | 12.9 | 15.1 |
| 1024-QAM | 6,545 | 8.2 | 10.3 | 12.1 |
| 4096-QAM | 5,465 | 6.9 | 8.6 | 10.1 |

The small build issues a quarter-circulant a cycle (99.76%, `make
test-top-throughput`), so it leaves about a quarter of these figures.

### Team codes

The team's codes keep the DVB N and K for each rate (the short rate 9/10 code
uses K = 14,760, 41 whole groups), circulant size 360 and the staircase
accumulator. `make model-codes` writes each code's degree profile, layer
degrees, the hazard bound dv x (12 + d + 1) / circulants (limit 1.087) and
the predicted hazard share of both builds. Every team code predicts 0.0%; the
bound runs from 0.27 to 0.70 for the normal codes and 0.46 to 0.90 for the
short ones, against 0.25 to 0.69 for the DVB-S2 normal profiles.

The project's simulator and synthesis tools are described in `tools/`.
