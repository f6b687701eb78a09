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
