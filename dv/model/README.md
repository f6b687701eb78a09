# Reference model

`mgzmodel` is the bit-exact, transaction-level model of the engine, written
from doc/datapath.rst and doc/interface.rst. It needs Python 3.11 with NumPy
and galois 0.4.11 (dv/requirements.txt).

| module | content |
| --- | --- |
| `codes` | the team's quasi-cyclic codes (circulant 360, both frame lengths, staircase accumulator), their schedule, the hazard bound and the hazard-share estimate of both builds, descriptor lists of a case's own and the descriptor rules |
| `encode` | LDPC encoding (running xor of the staircase) and BCH encoding over GF(2) |
| `bch` | BCH encoder (byte-wise remainder register) and decoder (syndromes, Berlekamp-Massey, Chien search over the N_bch positions, failure by the length register) on galois fields |
| `paritycheck` | parity check built with galois.GF2 from the descriptor list alone, independent of the decoder |
| `demap` | constellations, table sets and the demapper (search, square QAM and rotated square QAM, weighting, rounding, saturation) |
| `bitdi` | bit deinterleaver (sequential and column-row with twist, demultiplexing and parity reordering) and the served list of table sets |
| `ldpc` | layered min-sum in descriptor order, batched over frames |
| `sumproduct` | floating-point layered sum-product, the accuracy reference |
| `channel` | Gaussian noise on the constellation, the Q delay of rotated frames and cell words |
| `frame` | one frame from cell words to the output record, with the memory lane's Q pairing |
| `vectors`, `replay` | vector files for the testbenches (see VECTORS.md) |
| `randomcase` | frames drawn from a case's own seed for the random top-level mixes |
| `table`, `accuracy` | the code table and the accuracy measurement |
| `rotation` | frame error rate of rotated against square 16-QAM with fading and erasures |
| `timeinterleave` | DVB-T2 cell and time interleavers, the team's L_0 generators, and a deinterleaver through a TI buffer in LPDDR |

| target | what it runs |
| --- | --- |
| `make model-test` | the self-tests in dv/model/tests (part of `make test`) |
| `make model-slow` | the full-size galois.BCH cross-check, outside CI |
| `make model-vectors` | every case of dv/tests/cases into build/model/vectors |
| `make model-codes` | the code table into build/model/codes.rst |
| `make accuracy` | fixed point against sum-product, short rate 1/2 and 9/10, 500 frames a point, cap 50, outside CI |
| `make model-rotation-fer` | rotated against square 16-QAM on a fading channel with erasures into build/model/rotation_fer.txt, outside CI |

The team's short rate-9/10 code has K = 14,760 (41 groups), because 14,580
is not a whole number of 360-bit groups.

The schedule estimate issues from a window of four descriptors and writes
back under the run rule of doc/datapath.rst: a layer's writes are one run
that starts in cycle max(t_last + 13, w_prev + 1). The small build follows
the same rule in quarter-circulant cycles, where a circulant takes four
issue cycles and its layer's run four write cycles per circulant, and the
code table gives the predicted hazard share of both builds.

Rotated square QAM (class 2) finds its raw metrics twice, from the row and
column minima located by counting the thresholds `-4jR` and `-4jP` that the
row and column keys lie below, and from every point's full metric. Both run in
int64, where the largest intermediate values (about 2^41 at 256-QAM, even for
a basis past the table check's bound) cannot overflow. Any difference raises
`RotatedMismatch`, so every model run of the class compares the two, and the
vectors carry the values of the full metric. The entry points that other
benches use are `demap.demap(ts, i, q, csi, noise_scale, csi_q)` on cells as
the demapper takes them, `demap.rotated_raw_metrics(ts, i, q, w_i, w_q)`,
`frame.pair_rotated(i, q, csi)` for the memory lane's pairing and
`channel.delay_q(i, q)` for the transmit side.

## Rotated 16-QAM on a fading channel

`make model-rotation-fer` gives the frame error rate of 16-QAM on the team's
short rate-1/2 code through the bit-exact demapper, bit deinterleaver (DVB-T2
style) and decoder (cap 50), for square QAM (class 1), class 2 at zero
rotation and class 2 at the DVB-T2 angle of 16.8 degrees. The three see the
same data, fades, erasures and noise. A frame error is a decoded LDPC codeword
with any wrong bit (BCH is not applied). The run takes 400 frames a point
(`ROTATION_FRAMES`) on two processes (`ROTATION_JOBS`) and took 16 minutes on
a shared machine.

The channel stands for an ideally interleaved OFDM channel with perfect
channel knowledge. Every cell as sent is multiplied by its own Rayleigh
amplitude, of unit mean power and independent from cell to cell, and takes
Gaussian noise at the given Es/N0 (mean received cell energy over the noise).
The receiver divides the cell by its amplitude, rounds and clips it to 12
bits, and sends 64 times the squared amplitude, at most 255, as the cell's
weight. A share of the cells, drawn independently, is erased (I, Q and weight
0). Rotated frames are sent with the Q delay and paired as the memory lane
pairs them, so the two components of a rotated point fade and are erased
independently, while both components of a class-1 point share one cell. The
model has no delay or Doppler profile, no correlation between neighbouring
cells, no channel estimation error, phase noise or impulsive noise, and not
the DVB-T2 cell, time and frequency interleavers. The weights are exact apart
from their 8-bit rounding.

| erased | Es/N0 (dB) | class 1 | class 2 at 0 degrees | class 2 at 16.8 degrees |
| --- | --- | --- | --- | --- |
| 15% | 9.00 | 0.710 (284) | 0.512 (205) | 1.000 (400) |
| 15% | 9.25 | 0.203 (81) | 0.100 (40) | 0.980 (392) |
| 15% | 9.50 | 0.018 (7) | 0.005 (2) | 0.657 (263) |
| 15% | 9.75 | 0.000 (0) | 0.000 (0) | 0.158 (63) |
| 15% | 10.00 | 0.000 (0) | 0.003 (1) | 0.005 (2) |
| 45% | 17.00 | 0.833 (333) | 0.805 (322) | 0.172 (69) |
| 45% | 17.50 | 0.593 (237) | 0.550 (220) | 0.013 (5) |
| 45% | 18.00 | 0.292 (117) | 0.263 (105) | 0.000 (0) |
| 45% | 19.00 | 0.040 (16) | 0.040 (16) | 0.000 (0) |
| 45% | 20.00 | 0.000 (0) | 0.003 (1) | 0.000 (0) |

Each entry is the frame error rate with the frame errors in parentheses.
Interpolated in log FER between neighbouring points, a 10% frame error rate
is reached at these Es/N0:

| erased | class 1 | class 2 at 0 degrees | class 2 at 16.8 degrees |
| --- | --- | --- | --- |
| 15% | 9.32 dB | 9.25 dB | 9.78 dB |
| 45% | 18.54 dB | 18.51 dB | 17.10 dB |

With 45% of the cells erased the rotation gains about 1.4 dB, because a
rotated point whose one component is erased keeps its bits in the other. With
15% erased it costs about 0.5 dB at this low code rate, where the code itself
restores the erased bits of square QAM. Class 2 at zero rotation, with its
exact max-log metric, is level with class 1 or slightly ahead.

## Cell and time interleaving

`timeinterleave.transmit(blocks, generators, cols)` cell-interleaves each FEC
block of a TI block and time-interleaves the TI block. Cell q of FEC block r
goes to position L_r(q) = (L_0(q) + P(r)) mod N_cells. FEC block r is then
written column by column into columns COLS x r to COLS x r + COLS - 1 of an
N_r x N_c matrix (N_r = N_cells / COLS, N_c = COLS x N_FEC), which is read row
by row. COLS is 5 for DVB-T2 and 1 for a PLP without time interleaving.
`receive(stream, n_cells, n_fec, generators, cols, buffer_bytes)` inverts
both through an image of one TI buffer in LPDDR and returns the FEC blocks in
decoding order with the bytes written and read. The RTL contains no time
deinterleaver; the receive side describes one that works over an LPDDR port.

L_0 and P(r) take N_d-bit candidates, with 2^(N_d - 1) < N_cells <= 2^N_d,
and skip every candidate of N_cells or more. Candidate i of L_0 has the top
bit i mod 2 over an (N_d - 1)-bit register. R_0 and R_1 are zero, R_2 is
0...01, and every later step shifts the register toward bit 0 and puts the
parity of its tapped bits into the top bit. Low bit j of the candidate is
register bit `permutation[j]`. The taps must include bit 0. With maximal taps
the odd period of the register makes the candidates of a full period a
permutation of 0 to 2^N_d - 1. P(r) is the r-th value below N_cells of a
counter from 0 bit-reversed over N_d bits, restarted with each TI block.

The standard's taps and permutations are not in the reference documents, so
the team tests with generators of its own. The taps are the first maximal
ones that `find_maximal_taps` finds, fewest taps first and then the smallest
mask. The permutations are fixed shuffles that are neither the identity nor
their own inverse.

| N_d | DVB-T2 N_cells | taps | permutation (register bit of low bit 0, 1, ...) |
| --- | --- | --- | --- |
| 11 | 2,025 | 0x009 | 9 2 7 4 0 6 5 3 1 8 |
| 12 | 2,700, 4,050 | 0x005 | 8 5 4 0 7 10 1 9 2 6 3 |
| 13 | 8,100 | 0x107 | 6 8 4 2 10 9 1 3 11 5 0 7 |
| 14 | 10,800, 16,200 | 0x027 | 4 7 5 1 10 0 3 12 9 8 11 6 2 |
| 15 | 32,400 | 0x1007 | 12 2 5 11 0 7 10 9 13 4 6 3 8 1 |

The TI buffer holds the matrix in bands of B rows, B being 16 for
N_c <= 512, 8 up to N_c = 1,024 and 4 up to 2,048. N_r is padded up to a
multiple of B. Within a band, tile c holds the B cells of column c in row
order, and the band pitch of B x N_c 4-byte cells is rounded up to 64 bytes.
A padded TI block takes ceil(N_r / B) times the pitch. Every access is an
aligned 64-byte burst: a band is written as consecutive bursts, and a FEC
block's COLS adjacent tiles in a band are read as one range widened to
64-byte boundaries. Over every DVB-T2 TI block of at most 2^19 + 2^15 cells
(COLS 5 and 1), the largest is short 256-QAM with N_FEC = 275, which pads to
561,000 cells and 2,245,632 bytes, the smallest TI buffer that takes every
such block. The LPDDR traffic over the same blocks, in bytes a cell of the TI
block, is as follows (`make model-test`).

| B | written | read |
| --- | --- | --- |
| 16 | 4.00 to 4.11 | 4.00 to 4.11 |
| 8 | 4.03 to 4.04 | 4.84 |
| 4 | 4.01 to 4.04 | 6.40 to 6.45 |

Row padding sets the upper ends (405 rows pad to 416 at B = 16 and to 408 at
B = 8 and 4), and widening to 64 bytes sets the reads at B = 8 and 4, 4.8 and
6.4 bytes a padded cell. `make model-test` checks that L_0 is a permutation
for every N_d, for every DVB-T2 N_cells and for both ends of each N_d's range,
and runs TI blocks of every DVB-T2 size through the round trip. `make
model-slow` checks L_0 for every N_cells of each N_d.
