# Model vector files

The reference model writes the expected results of each test case as plain
text that the testbenches read with `$fgets` and `$sscanf`. Every file starts
with a `#` line saying that it was generated, and lines that start with `#`
are comments. Hex words have eight digits.

A case is described by a small JSON file in `dv/tests/cases/` (codes per code
slot, table sets, MODCOD map, stream settings and the frames to send, with
their Es/N0). The vector sets are generated at test time:

```
make model-vectors
```

which runs `python3 -m mgzmodel.vectors --into build/model/vectors
dv/tests/cases/*.json` (from `dv/model`, one process for all cases), so the
testbench takes `+VECTORS=build/model/vectors`. One case alone is written by
`python3 -m mgzmodel.vectors CASE.json OUTDIR`.

Every case in that folder is generated. The ones written with the model are:

| case | frames | outcome in the model |
| --- | --- | --- |
| `qpsk_normal_1_2` | stream 0 (memory), 3 QPSK normal rate-1/2 frames, DVB-S2 style (sequential, parity reordering) | all converge |
| `mem2` | stream 0 (memory), 4 frames alternating short 2/3 16APSK (DVB-S2 style) and short 8/9 64QAM (random channel-state weights); the 16APSK frames are near their threshold | all converge, 16APSK after 18 and 20 iterations |
| `sat2` | stream 1 (satellite), 3 short 9/10 8PSK frames | all converge |
| `mixed` | stream 0 (memory), 3 short 2/3 16APSK frames; stream 1 (satellite), 3 short 9/10 8PSK frames | all converge |
| `mixed_drop` | stream 0 (memory), 6 short 2/3 16APSK frames near threshold; stream 1 (satellite), 4 short 9/10 8PSK frames | 3 memory frames stop at the cap (30), two of them with a BCH failure; the rest converge |
| `bch_edges` | stream 0 (memory), LDPC codewords around BCH words with t and t + 1 errors at the first and last positions (short 1/2 with t = 12, normal 8/9 with t = 8), and one with a single error | t and 1 errors corrected, t + 1 flagged as BCH failures |
| `s2_tiles` | stream 0 (memory), one frame each of the largest parity tiles: QPSK normal 1/4 (Q = 135, sequential), 8PSK normal 3/5 (Q = 72, two parity columns), 16APSK short 2/3 and 32APSK normal 3/4 (two parity columns each) | all converge |
| `table_error` | stream 0 (memory), 16APSK short 1/2 and 8PSK normal 1/2 in DVB-S2 style, which the bit deinterleaver does not serve, then one 8PSK short 3/5 frame | ERROR TABLE, ERROR TABLE, converges |

The `top_*` cases were added for the top-level testbench in the same format.
Among them, `top_periph_*` serve the pause, flush, bypass, readback, statistics
and error tests (`top_periph_flush` has one frame that runs to its cap of 40
and `top_periph_stats` two that stop at their cap of 30 with a BCH failure,
then a TABLE error and a bypass frame on the memory stream),
and `top_random_<seed>_<build>` hold 50 frames each drawn by `random_frames`
over every stream of the small (2) or large (8) build.
`top_frame_errors` has two memory frames whose descriptor cell count is one
short of `N / BITS` and four past it, one whose descriptor names a code slot
that is never loaded, and one with a count one short and a table set that is
not served. The model gives them ERROR 3 (CELL_COUNT), ERROR 4
(CODE_INVALID) and ERROR 3, since the count is checked before the table set.
The CODE_INVALID record has SHORT 0, because the header of a slot that was
never written reads 0. Two more frames name a never-loaded slot and also
carry a count one short of and four past `N / BITS`. The model gives them
CODE_INVALID, because an invalid header leaves the frame length unknown, and
a good frame follows them.
`top_sat_unmapped` has five satellite frames of stream 1. The third goes
through a MODCOD map entry that is valid but names code slot 11, which the
case never loads, so the model lists it in `drops.txt` as UNMAPPED with
index 2 spent, and the frames around it decode.
`top_random_full_<build>` draws 16 (small) or 32 (large) frames the same way
from three hard modes of 4096-QAM (normal rate 3/4 and 9/10, short rate 3/4,
near their thresholds), which take 10 to 30 iterations in the model with CAP
and BUDGET at 30, so that the pool fills.
`top_input_short_<build>` hold short frames on every stream of the small (2)
or large (8) build, the first half of the streams memory and the rest
satellite: 26 memory frames (square QPSK to 4096-QAM in DVB-T2 style, 8PSK,
16APSK and 32APSK in DVB-S2 style and the four rotated sizes, twice each, the
second rotated round with random weights) and 27 satellite frames (the nine
satellite modulations three times). Every frame converges after 2 to 4
iterations in the model, with no BCH correction.
`top_input_onepass_<build>` hold short 4096-QAM frames in DVB-T2 style of
the team's rates 1/2, 3/5, 2/3, 3/4, 5/6 and 8/9, each of which takes one
pass. The small case has 14 memory frames on stream 0 (CAP = BUDGET = 1) and
14 satellite frames on stream 1 (`bypass`). `top_input_onepass_bypass_small`
has the same frame list with the settings swapped, `bypass` on stream 0 and
CAP = BUDGET = 1 on stream 1, and seed 86. The large case has 6 frames on
each stream, memory on streams 0 to 3 and satellite on 4 to 7, with CAP =
BUDGET = 1 on streams 0, 1, 4 and 5 and `bypass` on 2, 3, 6 and 7. The
memory frames are at an Es/N0 of 30 to 40 dB and the satellite frames at
35 dB. In the model every decoded frame stops at its cap after one
iteration (STOP 1), some with BCH corrections and some with a BCH failure,
and every bypass frame has ITERATIONS 0 and STOP 3.
The `top_last_pass*` cases load `natural_4_5`, a short code of the case's own
(K = 12,960, 36 information groups, 9 layers, 130 circulants) whose layers
are decoded in row order, so that the first entries of each layer wait on
groups that the layer before writes. Its last layer holds entries 126 to 129
on groups 43, 7, 44 and 1: entries 126 and 127 wait on the writes of layer
7, whose list has group 43 behind three entries that wait on layer 6 and
group 7 last. The frames are 4096-QAM in
DVB-T2 style (1,350 cells). In `top_last_pass`, stream 0 (memory, CAP 1) has
a frame of that code, which stops at its cap with a BCH failure, then a QPSK
normal rate-1/2 frame (32,400 cells) that stops at its cap, and stream 1
(satellite, CAP 1) a frame of that code. In `top_last_pass_cap` a memory
frame converges after 3 iterations at CAP 3 and a satellite frame after 2 at
CAP 2. In `top_last_pass_queue`, stream 1 (memory, CAP 30) first has a
normal rate-3/4 frame that runs to its cap, and stream 0 (memory, CAP 1) a
frame of the listed code, one of short rate 1/2 whose first entry names
group 45 (ERROR 1, TABLE), and one of short rate 1/2 intact; stream 1 ends
with a normal rate-3/4 frame that converges after 3 iterations.
`summary.txt` of each generated folder gives the model's iterations, stop
reason, BCH result and error code of every frame, then the totals (see
below).

## Served table sets

The model follows the served list of doc/interface.rst ("Table sets"). A
frame whose table set is not on it, or whose K_GROUPS is not below the
frame's group count, gets a record with ERROR 1 (TABLE), STOP 3, ITERATIONS
0, no BCH result and no payload (status word 1 = `00010300`, word 2 = 0). Its
cells are still generated and sent, and its `llr_<n>.txt` and `hard_<n>.txt`
hold only the header line. The interleaver styles of a case are:

| style | table set |
| --- | --- |
| `sequential` | MODE 0, no parity reordering |
| `s2` | QPSK: MODE 0 with PARITY_REORDER (DVB-S2 has no bit interleaver for QPSK). 8PSK, 16APSK, 32APSK and QAM: MODE 1 with BITS columns, no twist, PARITY_REORDER |
| `t2` | MODE 1 with 2 x BITS columns where that is at most 24 and divides N (else BITS), column twists and a pairwise demultiplexer, no parity reordering |

With the team's codes, every DVB-S2 pair is served in DVB-S2 style (QPSK at
every rate, 8PSK from rate 3/5, 16APSK from 2/3 and 32APSK from 3/4, both
frame lengths), and so are a few pairs that DVB-S2 does not use (8PSK short
from 1/3, 16APSK and 32APSK from 3/5). 8PSK normal below 3/5 and 16APSK or
32APSK below 3/5 are refused as above. Every case
except the first two frames of `table_error` uses a served table set. A
satellite frame whose BITS is outside 2 to 12 or does not divide N is
dropped as UNMAPPED, not refused, and no case contains one.

A satellite frame is dropped as UNMAPPED, as the MODCOD map gives it, when
its MODCOD has no map entry, or the entry names a code slot or table set
that the case never loads (an all-zero header or table set, so an invalid
header or BITS 0), or a table set whose BITS is outside 2 to 12 or does not
divide N. Such a frame is listed in `drops.txt`, spends its index, and is
left out of the counters and totals of `summary.txt`. Its `expect_<n>.txt`
still holds the record it would have had if admitted. The model does not
predict the causes that depend on timing or on the stream's state (NO_SLOT,
QUOTA, PAUSED, DISABLED and the cut frames).

## Totals and the throughput case

After the frame lines, `summary.txt` gives each stream's record counters
of doc/interface.rst as they read when every frame of the case writes its
record (`frame.stream_counters`). ITERATIONS adds up the records with STOP 0,
1 or 2 and NONCONVERGED counts those with STOP 1 or 2, so bypass and error
records add to neither:

```
stream 0 frames_out 9 iterations 98 nonconverged 2 bch_corrected 17 bch_failed 3 frame_errors 1
```

The last lines are, for each code, then for the case:

```
code normal_3_4 frames 40 iterations 471 circulants per iteration 630 circulants 296730
total frames 40 iterations 471 circulants 296730
```

where `iterations` is the sum of the completed iterations of the frames and
`circulants` the sum of iterations times the code's circulants per
iteration, that is the circulants the decoder issues without a squashed one.

`top_throughput` has 40 normal frames of the team's rate-3/4 code with
4096QAM in DVB-T2 style, five from memory on each of the eight streams, at
an Es/N0 of 31.1 dB with CAP = BUDGET = 30. In the model every frame
converges, after 9 to 16 iterations, 471 in all (11.8 on average), so the
decoder needs about 7,400 cycles a frame against 5,400 cells of input. The
case sets `min_average_iterations` to 10 and the generator stops with an
error if the model's average falls below it. The case needs the eight
streams of the large build. Its generation takes about 20 seconds alone.

## Case description

| key | meaning |
| --- | --- |
| `seed` | seed of the data and noise generator |
| `codes` | code slot to code name (`normal_1_2`, `short_9_10`, ...), or an object with `name`, `ms_mode` (0 normalized, 1 offset) and `ms_param`, optionally `group_at` (entry to group, entries loaded with another group), or a descriptor list of the case's own (see below) |
| `tables` | table set to `modulation` (qpsk, 8psk, 16apsk, 32apsk, 16qam ... 4096qam), `style` (sequential, s2, t2), `length` (normal, short), `esn0_db` (sets the output shift) or `shift`, and `name` |
| `modcods` | MODCOD to `[code slot, table set]` |
| `streams` | stream to `source` (memory, satellite), `cap`, `budget`, `bypass` and, for satellite streams, `noise_scale` (else taken from the stream's first frame) |
| `frames` | list of frames: `stream`, `code`, `tables`, `modcod`, `esn0_db`, `count`, and optionally `cap`, `bypass`, `csi` (a weight, `random`, or a list of weights repeated over the cells as sent), `csi_at` (pairs `[index, weight]` that set single cells' weights as sent, negative indices from the end), `erase` (indices of cells as sent, negative from the end, whose I, Q and weight are sent as 0), `noise_scale`, `bch_errors`, `invert` (every codeword bit sent as its complement), `flip_fraction` (that share of the bits, drawn at random, sent complemented), `replay` (`[first, last)`, iteration counts at which the budget may cut the frame) and, for memory frames only, `cell_count` (the descriptor's cell count, with the cells repeated or cut to it) and `code_slot` (the code slot the descriptor names, which may be one the case never loads) |
| `min_average_iterations` | optional floor for the model's average iterations over the case |
| `random_frames` | optional: `count` frames appended to `frames`, each with a stream drawn from `streams` and a mode (`code`, `tables`, `modcod`, `esn0_db`) drawn from `modes`, with up to `esn0_spread_db` added to its Es/N0, from its own `seed` (module `randomcase`) |

## Codes of a case's own

A code slot given as an object with `layers` is a descriptor list of the
case's own (`codes.listed_code`). Its keys are:

| key | meaning |
| --- | --- |
| `name` | name in the summary |
| `length` | `short` or `normal` |
| `k_groups` | K / 360 |
| `t` | BCH errors (default 12) |
| `ms_mode`, `ms_param` | min-sum correction (default normalized, 7) |
| `layers` | one list a layer in decoding order, each entry `[group, shift]`, or `[group, shift, 1]` for the staircase entry |
| `rows` | check row group of each layer (default row order) |

LAST_IN_LAYER and REPEAT follow from the lists. The parity part must be the
staircase that the encoder accumulates: row 0 holds group K/360 at shift 0
and the last parity group at shift 359 (staircase), every other row `j`
groups K/360 + j - 1 and K/360 + j at shift 0. Any other list is refused,
as is one that breaks a descriptor rule of doc/interface.rst.

A team code with `group_at` is loaded with the named entries' groups
replaced and is not checked. When the list then breaks a descriptor rule
(`codes.descriptor_fault`), every frame of the slot ends with ERROR 1
(TABLE), STOP 3, ITERATIONS 0 and no payload, after the cell count and table
set checks, and its cells are still codewords of the intact code.

## Rotated table sets

A table set entry with `"class": "rotated"` is rotated square QAM (CLASS 2).
Its keys are:

| key | meaning |
| --- | --- |
| `class` | `rotated` |
| `modulation` | `qpsk`, `16qam`, `64qam` or `256qam`, which gives BITS 2, 4, 6 or 8 |
| `bits` | BITS itself, in place of `modulation`, any value from 1 to 15 that divides N, so that a refused size such as 10 can be asked for |
| `basis` | optional `[U1, U2, V1, V2]`, signed 12-bit, written to words 4 and 5 as given |
| `angle_deg` | optional rotation angle when there is no `basis` (default the DVB-T2 angle: 29.0, 16.8, 8.6 and atan(1/16) degrees for BITS 2, 4, 6 and 8) |
| `style`, `length`, `esn0_db` or `shift`, `name` | as for the other table sets |

From an angle t the basis is `U1 = V2 = round(A cos t)`, `U2 = -round(A sin t)`
and `V1 = round(A sin t)`, with `A` the class-1 step of the size
(`1536 // (2**h - 1)`), lowered one at a time until
`(2**h - 1)(|U1| + |U2|)` and `(2**h - 1)(|V1| + |V2|)` are at most 2047. QPSK
at 29 degrees comes out at `A = 1506`; the other sizes keep their step. Word 1
and POINTS are 0. The shift and the noise scale follow the class: the weight
is inside the metric, so the shift is about 8 larger than for class 0.

A frame asks for a rotated frame by naming such a table set. On a memory
stream the frame is rotated: the model pairs the cells as the memory lane does
(cell `c` is demapped from I and weight of cell `c`, Q and weight of cell
`c + 1`, the last cell from Q and weight of cell 0). Every frame of a rotated
table set, on either lane, is sent with the transmit-side Q delay, so
`cells_<n>.txt` holds the cells as the testbench sends them: cell `i` carries
the I component of point `i` and the Q component of point `i - 1`, modulo the
cell count, with the noise and weight of cell `i`. A satellite frame of a
rotated table set is admitted when its BITS divides N and ends with ERROR 1
(TABLE). So does a memory frame with BITS other than 2, 4, 6 or 8 or a basis
past the bound, while a wrong `cell_count` gives CELL_COUNT first.

Weights apply to cells as sent. A cell's weight is the I weight of its own
point and the Q weight of the point before it, so a list in `csi` sets the I
and Q weights of every point at once: point `c` takes the list's entry for
cell `c` as its I weight and the entry for cell `c + 1` (cell 0 for the last
point) as its Q weight. `csi_at` then sets single cells, so that
`[[0, 255], [-1, 1]]` gives the last point a Q weight of 255 and an I weight
of 1. With `erase`, for example `[0]` or `[-1]`, one component of a point at
the start or the end of the frame carries nothing, so that point's LLRs come
from its other component alone and a wrong pairing there changes them. The
noise scale of a memory frame with a weight list is set for the list's
largest weight.

## Assumed starting state

The register script assumes the state after a core reset, where every code
slot and table set has bank 0 active. It writes bank 1 (the shadow bank) and
then commits, so bank 1 is active afterwards. It does not write the global
CTRL, the stream CTRL or the ring registers, because they depend on the
testbench's memory map.

## Staged code slots and table sets

Code slots and table sets numbered 32 and up are staged: the register script
leaves them out, and a testbench loads one into code slot (table set) number
mod 32 while frames flow. A frame that names one uses it as its code or
table set, and `frames.txt` gives the staged number, so the testbench knows
what to load. A MODCOD map entry that names a staged slot or set is written
with the number mod 32.

## Files of a case folder

| file | content |
| --- | --- |
| `regs.txt` | register writes in order, one a line: byte address and data in hex (`00820 00000c71`) |
| `frames.txt` | one frame a line, decimal: stream, lane (0 memory, 1 satellite), frame index, MODCOD, code slot, table set, noise scale, cell count |
| `cells_<n>.txt` | cell words of frame `n`, one a line, in the satellite `tdata` layout (I [11:0], Q [23:12], weight [31:24]) |
| `expect_<n>.txt` | expected record of frame `n`: the four status words, then the payload words |
| `llr_<n>.txt` | channel LLRs of frame `n` in quasi-cyclic order, one a line, two hex digits (6-bit value sign-extended to 8 bits) |
| `hard_<n>.txt` | decoder hard decisions of frame `n` before BCH, 32 a word, bit `m` of word `w` is codeword bit `32w + m` |
| `code_<s>.txt` | code slot `s`: the eight header words with DESC_BASE 0, then its descriptors, for a testbench that loads the slot itself |
| `tables_<t>.txt` | the 64 words of table set `t` |
| `expect_<n>_at_<i>.txt` | for a frame with `replay`, the record when the budget stops it after `i` iterations |
| `drops.txt` | one satellite frame a line that the MODCOD map drops, decimal: frame number, stream, frame index, MODCOD, code slot and table set of its map entry (0 0 when there is none), drop cause (2 UNMAPPED) |
| `summary.txt` | one line a frame (a dropped frame gives its cause only): code, table set, noise scale, iterations, stop reason, BCH result, error code and payload bit errors against the sent data (-1 when the frame did not converge, failed BCH or has an error code), then the totals |

`regs.txt` holds, for each code slot used, the eight header words, the
descriptors (packed as in the descriptor store) and the CODE_COMMIT write;
then each table set's 64 words and its TABLE_COMMIT write; then the MODCOD map
entries and each stream's ITER register, and NOISE_SCALE for satellite
streams. Frames are numbered `n = 0, 1, ...` in the order of `frames.txt`.
For memory frames the noise scale of `frames.txt` goes into descriptor word 4
and the MODCOD into descriptor word 3 [22:16]. Satellite frames use the
stream's NOISE_SCALE, and the MODCOD goes to `tuser[7:1]` of the frame-start
cell.

`expect_<n>.txt` holds the record bytes from byte 0 as little-endian 32-bit
words, up to the end of the 16-byte beat that holds the last payload bit, with
padding bits 0. Its length is always a multiple of four words. The frame index
in status word 0 counts the stream's frames in list order from 0.

## Budget cuts

The expected records assume that no frame is cut back by the iteration
budget. The cases set BUDGET equal to CAP, so no cut can happen. Where a test
sets a lower budget, a frame may be cut when no whole normal slot is free. A frame cut by the budget is
checked by replaying the model at the reported iteration count:

```
cd dv/model && python3 -m mgzmodel.replay ../tests/cases/<case>.json <n> <iterations>
```

prints the record that frame `n` must carry when the decoder stops it after
that many iterations, in the format of `expect_<n>.txt`.

## Requests from tb

* The top-level testbench writes every record it takes from an output ring to
  `build/tb/sim-logs-<config>/records_<test>.txt` (and `logs-<config>` for the Verilator runs): a
  line `# stream S index I` before each record, then its words in the format of `expect_<n>.txt`.
  Please provide the galois parity checker as a command over such a file and its case folder. A
  record carries only the K_bch corrected data bits (the whole codeword only in bypass), so the
  testbench cannot hand over the decoder's hard decisions of a converged frame; if the check needs
  them, say which form you want (the pool readback window could be read before the slot is freed).
* The top-level tests use four cases of their own, `top_mem_qpsk`, `top_sat`, `top_mixed` and
  `top_drop` (dv/tests/cases/top_*.json, written by tb). They set BUDGET equal to CAP, so the
  expected records never depend on a budget cut.

## Changes for tb

- `top_mem_qpsk` (file unchanged): DVB-S2 style QPSK is now MODE 0 with
  PARITY_REORDER instead of two columns, because DVB-S2 has no bit
  interleaver for QPSK and the two-column form (Q = 90 over one parity
  column of 32,400 rows) is not on the served list. Its expected records
  changed with it (iterations 8, 7, 5 and 6 in list order, all converged).
- `top_drop`, `top_mixed` and `top_sat` use served table sets and are
  unchanged. `top_mixed` keeps 16APSK in DVB-T2 style on short 1/2, which is
  served (column-row, no parity reordering), though no DVB standard uses it.
- New `top_throughput` for the issue-share test (see above). It names
  streams 0 to 7, so it runs only on the large build.
- New `table_error` expects ERROR TABLE records for its first two frames.
- `mem2`, which the AXI random-latency test reads, still has four memory
  frames on stream 0, now short 2/3 16APSK in DVB-S2 style for the 16APSK
  ones.
- `summary.txt` lines gained an `error N` field before `payload errors`,
  and the case ends with the total lines above.
