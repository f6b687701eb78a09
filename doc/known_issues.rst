Known issues
============

Every failing test, missed target and feature not built yet stands here with
its reason. The test runner accepts a failing test only if it is named in the
first list, in the form ``suite test``, and a surviving mutant only if the
second list names it as ``mutant ID``.

Failing tests
-------------

These top-level tests of ``make test`` fail:

- ``test-top modes_s2_tiles``: an 8PSK normal rate-3/5 frame in DVB-S2 style
  (two parity columns, Q = 72) that another memory frame follows closely
  never leaves the pool, and no later frame comes out; alone it decodes
  correctly. Both builds.
- ``test-top modes_alternate``: the same hang at the stream's second 8PSK
  normal rate-3/5 frame, which a short frame follows. Both builds.
- ``test-top sat_overflow_loss``: with the core clock stopped while the
  satellite port sends, the cells and the two frame starts lost past the
  FIFO are not counted as OVERFLOW and spend no index; the first frame is
  counted as EARLY_START at the next frame start. Stopping the core clock is
  the only way the ports can fill the FIFO, and the specification does not
  say whether the port must account for losses then.
- ``test-top input_rate_memory``: back-to-back memory frames of 8PSK normal
  3/5 and 16APSK normal 3/4 in DVB-S2 style never leave the bit
  deinterleaver, so the case stops after its third frame. The three frames
  that reached the demapper were taken without a stall, with 65 cycles of
  header and table words between them.
- ``test-top-large input_rate_memory``: the same in the large build.
- ``test-inpath colrow_back_to_back-38``: a column-row 16APSK 3/4 normal frame,
  whose parity column starts at its first row, follows two 8PSK 3/5 normal
  frames on the same lane at full pool rate. Its first cells wait about 90
  cycles for the previous frame's held band and last parity band to be read,
  because both frames share the lane's parity readers and band slots. The run
  is kept out of ``sim-inpath``, which the mutant runs use.

Two reach checks of ``make formal``, which is not part of CI, fail:

- ``formal hazard_small_reach``: at 90 lanes the bound of 17 cycles does not
  reach a frame that waits on the previous frame's write, so the hazard
  property is checked there within one frame and across squashes only.
- ``formal pool_reach``: the bound of 10 cycles never sees a slot freed and
  granted again, so "no subslot allocated twice" is checked for first grants
  only.

Surviving mutants
-----------------

The deliberate test bugs of ``dv/mutants/mutants.tsv`` below are not caught
by the bench named in their row (``make mutants``). Two are proved
equivalent to the design, one is waived as equivalent, two more are
equivalent by reading but not proved, and each other one is a gap in its
bench that needs a new test.

- ``mutant M30``: waived as equivalent. ``scaled > MAG_MAX`` and
  ``scaled >= MAG_MAX`` both give ``MAG_MAX`` when ``scaled`` equals it.
- ``mutant M07``: equivalent, proved unbounded by ``make mutants-equiv``.
  The gap counter is also cleared whenever a cell waits at the FIFO head, and
  a frame enters assembly only with its frame-start cell at the head, so the
  counter is zero at every frame's first cell either way.
- ``mutant M19``: equivalent, proved unbounded by ``make mutants-equiv``.
  The lane writes its loss marker flag in the cycle it leaves the idle state,
  before any state reads it, so its reset value is never observed.
- ``mutant M21``: equivalent, not proved yet. The syndrome skip flag is read
  only while the syndrome stage holds a frame, and accepting a frame writes
  it, so its reset value never reaches an output.
- ``mutant M26``: equivalent, not proved yet. The search's fail flag is read
  only with its done pulse, and the cycle that raises done also writes the
  flag, so its reset value never reaches an output.
- ``mutant M17``: the reset value of the decoder's convergence accumulator is
  inverted, and no test sees a difference after a reset.
- ``mutant M20``: the reset value of the decoder's hard-decision-done pulse is
  inverted, and no test sees a difference after a reset.

Weaknesses found by probes
--------------------------

These do not fail a test today.

- With both lanes busy (``test-top-large input_rate``) the bit deinterleaver
  refuses 16 header or table beats of the memory lane while a satellite frame
  is in assembly, and the demapper in turn refuses 8. No cell is refused, so
  the input rate holds, but those memory frames start a few cycles later.
- In the small build with both lanes, seven of the eight back-to-back memory
  frames of ``input_rate`` wait for a slot, so the check of the gap between
  memory frames rests there on ``input_rate_memory``, which stops at its
  third frame (see the failing tests).
- The hazard share at the top level takes the sequencer's own class of each
  idle cycle from its checker. The issue share is counted from hard-decision
  writes, apart from the sequencer's bookkeeping.

- At a frame start the decoder's issue window holds only the descriptors
  fetched so far, because the fetch runs at the issue rate, so a hazard on
  the oldest entry in the first iteration can cost a cycle that a full window
  would hide.
- After frames of a code with high-degree layers, back-to-back frames of a
  low-degree code keep the long write-back latency until a gap in issue (the
  first short rate-1/4 frame after normal rate-9/10 frames stalls 17 cycles in
  the large build).
- A frame stopped at its cap or budget is decided only when the first
  circulant of its next iteration becomes eligible, so the next frame waits
  for that circulant's group to have no write in flight (seen by reading the
  sequencer, not measured).
- The converged-frame squash that restarts the frame behind it is not reached
  by the decoder bench, because it needs an iteration shorter than the
  convergence-result latency.
- The bit deinterleaver's column-row slot-full stall is not reached by its
  bench. The input stops with the chunk queue, which also stops the drain, so
  the columns cannot get a whole row of chunks ahead of the drain; the stall
  stays as a guard.
- At the BCH decoder's ports a Berlekamp-Massey length above ``t`` cannot be
  told apart from a failed root count, so the length check is tested on the
  Berlekamp-Massey stage alone, with syndrome sets drawn directly
  (``tb_bch_bm`` in ``make test-bch``).

Missed targets
--------------

- Formal: the decoder-hazard and pool proofs are bounded (depths 16, 17 and
  10, ``make formal``), not complete; one cycle deeper took more than five
  minutes and k-induction did not finish. The 12-lane proof of the four-word
  shift covers the rotator only, because ``mgz_ldpc`` elaborates at 360 and
  90 lanes alone.

- Clock: the whole large build meets the synthesis estimate of 2,222 ps
  with 29 ps to spare and misses the ideal-clock figure by 204 ps on the
  demapper's tag register into its configuration register
  (``make synth-top``). The bit deinterleaver alone meets the estimate by 3 ps and misses
  the ideal-clock figure by 62 ps on the column-row stall into the input
  stage's next-beat state (``make synth-bitdi``). Seven units missed the
  ideal-clock figure of their netlist when they were last synthesized
  (``make synth-<unit>``); the pool and the output unit have since been
  restructured and meet both figures, with 9 and 48 ps and with 35 and 35 ps
  to spare (``make synth-pool``, ``make synth-out``), and the BCH decoder
  meets them with 66 and 97 ps (``make synth-bch``). The whole small build
  meets the estimate with 1 ps to spare and misses the ideal-clock figure by
  239 ps on the sequencer's descriptor fetch into its buffer
  (``make synth-top-small``). No layout has been run.
- Input rate: back-to-back memory frames reach the demapper without an idle
  cycle (``make test-cellin``, ``mem_back_to_back_frames``), but each frame's
  header and 64 table words still travel in the cell stream, so 65 cycles
  between frames carry no cell (1.2% of a normal 4096-QAM frame, 4.6% of a
  short one). Sending them on a side port into a second table register set
  needs the bit deinterleaver to hold a second set too.
- Accuracy: the 0.3 dB bound is measured on the reference model
  (``make accuracy``), which the decoder matches bit for bit on every tested
  frame, and not on RTL simulations of 500 frames a point.

Features not built yet
----------------------

- ``make coverage``, ``make formal`` and ``make pnr`` are not part of CI, and
  ``make coverage`` does not exist yet;
  ``make pnr``, the equivalence check of routed netlists and the gate-level
  test have not been run.
- Column-row mode with parity reordering is served only for the DVB-S2 shapes
  (two parity columns without twist, ``Q <= 72``), as the specification lists.
- The bit deinterleaver keeps its column gathers and slots in flops by design,
  and has 47,338 flops in all (``make synth-bitdi``), not the tenth of the
  earlier 192,000 that was asked for.
- The behaviour of the PDK's fakeram and fakeregfile macros on a write cycle
  and on a read of the word being written is not defined by their Liberty
  files; the RAM wrappers assume that read data holds until the next read and
  that such a read returns the old word.
- Covering tests of the design review still planned: a formal proof of no
  read with a write in flight across a frame switch (R-01).
