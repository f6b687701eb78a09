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
pytest) and runs lint, test, elab, the mutants, the proofs and the Verilator
frame test. `make coverage` runs outside CI (see `doc/verification.rst`).

## Features

Working, and checked bit for bit against the reference model or an
independent implementation in the unit benches and the top-level tests:

- memory frames from per-stream descriptor rings and satellite frames through
  the asynchronous cell port, both lanes at once, with whole-frame drops by
  cause and the frame index spent;
- demapping of QPSK, 8PSK, 16APSK and 32APSK by exhaustive search over loaded
  points and of square QAM from 16 to 4096 points, with channel-state and
  noise weighting and 6-bit symmetric saturation;
- sequential and column-row bit deinterleaving with twist, demultiplexing and
  strided parity reordering (DVB-S2 shapes);
- layered normalized and offset min-sum over 360-lane circulants, repeated
  groups, the staircase circulant, early termination with a speculative next
  iteration and squash, iteration cap and budget, table-error checks, bypass,
  in both builds at the decoder level;
- BCH over GF(2^16) and GF(2^14) with up to 12 errors;
- the pool with slot quotas and short subslots, per-stream output order and
  output records with status words;
- the register map, shadow banks with refusal of writes in use, statistics
  and interrupt coalescing.

What is not built or not yet checked is listed in `doc/known_issues.rst`.

## Results

| figure | target | measured | make target |
| --- | --- | --- | --- |
| circulant issue share, 40 back-to-back normal rate-3/4 frames, decoder alone | at least 92% | 99.73% large, 99.86% small | `make test-decoder-issue` |
| hazard stalls, every team code, decoder alone | at most 8% | at most 0.90% large, 0.54% small | `make test-decoder-hazard` |
| cells refused by the demapper and bit deinterleaver at full pool rate, QPSK to 4096-QAM and 8PSK to 32APSK, whole frames | none | none | `make sim-inpath` |
| idle cycles at the demapper input between back-to-back memory frames, fixed memory latency | none | none (the next frame's header and 64 table words fill the 65 cycles between frames) | `make test-cellin` |
| loss against floating-point sum-product at 10% FER, 500 frames a point, 50 iterations (reference model) | at most 0.3 dB | 0.09 dB short 1/2, 0.03 dB short 9/10 | `make accuracy` |
| worst setup slack of the large build, synthesis estimate at the slow corner | 0 ps at 2,222 ps | 29 ps | `make synth-top` |

The throughput figures come from the decoder bench with an ideal pool, so a
top-level run can only be lower; the top-level throughput test is not run yet.

### Iterations the core leaves

At 450 MHz the large core makes 360 x 450 MHz = 162 billion edge updates a
second. With one cell entering a cycle, a normal frame arrives every
64,800 / b cycles, and an iteration of a team code takes as many cycles as the
code has circulants (540 for rate 9/10, 630 for rates 1/2 and 3/4, 792 for
rate 3/5, from `make model-codes`). At the 92% issue share this leaves, on
average per frame:

| modulation | cycles a frame | rate 3/5 | rates 1/2, 3/4 | rate 9/10 |
| --- | --- | --- | --- | --- |
| QPSK | 32,400 | 37.6 | 47.3 | 55.2 |
| 8PSK | 21,600 | 25.1 | 31.5 | 36.8 |
| 16APSK, 16-QAM | 16,200 | 18.8 | 23.7 | 27.6 |
| 32APSK | 12,960 | 15.1 | 18.9 | 22.1 |
| 64-QAM | 10,800 | 12.5 | 15.8 | 18.4 |
| 256-QAM | 8,100 | 9.4 | 11.8 | 13.8 |
| 1024-QAM | 6,480 | 7.5 | 9.5 | 11.0 |
| 4096-QAM | 5,400 | 6.3 | 7.9 | 9.2 |

### Team codes

The team's codes keep the DVB N and K for each rate (the short rate 9/10 code
uses K = 14,760, 41 whole groups), circulant size 360 and the staircase
accumulator. `make model-codes` writes each code's degree profile, layer
degrees, the hazard bound dv x (12 + d + 1) / circulants (limit 1.087) and
the predicted hazard share of both builds. Every team code predicts 0.0%; the
bound runs from 0.27 to 0.70 for the normal codes and 0.46 to 0.90 for the
short ones, against 0.25 to 0.69 for the DVB-S2 normal profiles.

The project's simulator and synthesis tools are described in `tools/`.
