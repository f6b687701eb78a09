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
make lint      # Verilator -Wall and slang on both builds
make test      # model self-tests, unit benches and top-level tests
make elab      # synthesis-tool check for latches, loops and undriven nets
make mutants   # deliberate test bugs of dv/mutants/mutants.tsv, one at a time
make formal    # SymbiYosys proofs at small sizes
make coverage  # Verilator line, branch and cover-point coverage of the RTL
make test-verilator  # one frame test on a Verilator build of the small top
```

`make test` is the test command. It ends with one line `N passed, N failed`.
Tests that fail and are listed in `doc/known_issues.rst` do not fail the run.
CI runs `.ci/run`, which installs the Python packages (NumPy, galois 0.4.11,
pytest) and runs lint, test, elab, the mutants, the proofs, the Verilator
frame test and coverage side by side on every core. Its steps and times are
given in `doc/verification.rst`.

## Features

Working, and checked bit for bit against the reference model or an
independent implementation in the unit benches and in the top-level tests of
both builds:

- memory frames from per-stream descriptor rings and satellite frames through
  the asynchronous cell port, both lanes at once, with whole-frame drops by
  cause and the frame index spent for every loss, and the next memory frame's
  header and tables read ahead while the current frame streams;
- demapping of QPSK, 8PSK, 16APSK and 32APSK by exhaustive search over loaded
  points and of square QAM from 16 to 4096 points, with channel-state and
  noise weighting and 6-bit symmetric saturation, in normal and short frames;
- sequential and column-row bit deinterleaving with twist, demultiplexing and
  strided parity reordering (DVB-S2 shapes), with the parity tiles in a banked
  row store of whole-word RAMs;
- layered normalized and offset min-sum over 360-lane circulants (90 lanes
  and a four-word shift in the small build), repeated groups, the staircase
  circulant, early termination with a speculative next iteration and squash,
  iteration cap and budget, table-error checks and bypass;
- BCH over GF(2^16) and GF(2^14) with up to 12 errors, including exactly t and
  t + 1 errors at the first and last positions;
- the pool with slot quotas and short subslots beside normal frames,
  per-stream output order and output records with status words;
- the register map, shadow banks with refusal of writes in use, code slots
  rewritten while frames flow, pause and flush, readback of any pool slot,
  statistics, interrupt coalescing by count and timeout, and the error
  interrupt with its cause register;
- every frame reported as converged at the top level satisfies all parity
  checks of its code, checked with galois on the words read back from the
  pool (``modes_parity``).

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
| cells refused at the bit deinterleaver input inside a frame, same run | none | none small, a 7-cycle hold of one 8PSK frame large (see the known issues) | `make test-top-input_rate` |
| cells refused by the demapper and bit deinterleaver at full pool rate, QPSK to 4096-QAM and 8PSK to 32APSK, whole frames | none | none | `make sim-inpath` |
| idle cycles at the demapper input between back-to-back memory frames, fixed memory latency | none | none (the next frame's header and 64 table words fill the 65 cycles between frames) | `make test-cellin` |
| loss against floating-point sum-product at 10% FER, 500 frames a point, 50 iterations (reference model) | at most 0.3 dB | 0.09 dB short 1/2, 0.03 dB short 9/10 | `make accuracy` |
| worst setup slack at 2,222 ps, synthesis estimate at the slow corner, whole large build | 0 ps or more | +29 ps | `make synth-top` |
| the same, whole small build | 0 ps or more | +1 ps | `make synth-top-small` |
| line and branch coverage of the RTL | 90% | 89.3% lines, 89.4% branches (incomplete run, see the known issues) | `make coverage` |

Synthesis of each unit at the slow corner with a 2,222 ps clock. Area is the
cells' area, with the PDK macros' area in parentheses where the unit has
them. The estimate is the synthesis tool's estimate of the laid-out block
(wires, clock tree and port buffers), and the ideal-clock figure is the
netlist's slack with ideal clocks and fan-out wire loads, before any repair.

| unit | cells | flops | area (um^2) | slack, estimate (ps) | slack, ideal clock (ps) | make target |
| --- | --- | --- | --- | --- | --- | --- |
| registers | 68,294 | 15,414 | 47,070 (35,637) | +5 | -175 | `make synth-regs` |
| cell input | 13,662 | 3,055 | 11,317 (9,265) | +14 | -138 | `make synth-cellin` |
| demapper | 98,726 | 19,124 | 14,170 | +28 | -247 | `make synth-demap` |
| bit deinterleaver | 198,523 | 47,338 | 42,913 (14,585) | +3 | -62 | `make synth-bitdi` |
| pool | 47,472 | 7,937 | 218,753 | +9 | +49 | `make synth-pool` |
| sequencer | 10,594 | 2,363 | 1,696 | +24 | +83 | `make synth-seq` |
| LDPC core | 334,967 | 40,620 | 153,380 (109,819) | +1 | +73 | `make synth-ldpc` |
| BCH decoder | 176,960 | 9,696 | 24,138 | +66 | +97 | `make synth-bch` |
| output | 9,568 | 1,378 | 1,296 | +35 | +36 | `make synth-out` |
| whole large build | 941,301 | 145,577 | 513,297 (381,475) | +29 | -204 | `make synth-top` |
| whole small build | 620,788 | 113,134 | 335,813 (247,624) | +1 | -239 | `make synth-top-small` |

The unit runs were made on the RTL as each unit was last changed, and the
whole-build runs before the last changes to the bit deinterleaver's close
logic and the pool's order queue head; those two units were not synthesized
again after them.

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
