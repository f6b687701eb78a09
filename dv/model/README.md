# Reference model

`mgzmodel` is the bit-exact, transaction-level model of the engine, written
from doc/datapath.rst and doc/interface.rst. It needs Python 3.11 with NumPy
and galois 0.4.11 (dv/requirements.txt).

| module | content |
| --- | --- |
| `codes` | the team's quasi-cyclic codes (circulant 360, both frame lengths, staircase accumulator), their schedule, the hazard bound and the hazard-share estimate of both builds |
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
