Known issues
============

Every failing test, missed target and feature not built yet stands here with
its reason. The test runner accepts a failing test only if it is named in the
first list, in the form ``suite test``, and a surviving mutant only if the
second list names it as ``mutant ID``.

Failing tests
-------------

- ``test-inpath colrow_wide_lanes-2``: two served short 4096-QAM column-row
  frames side by side, 24 columns on the memory lane and 12 on the satellite
  lane with their beats interleaved, end with the checker's "column-row
  chunk completed over a full slot" near their last rows. Built without the
  checkers the satellite frame ends without error after 674 of its 675
  chunks, so one chunk is lost unreported. The chunk queue always serves the
  memory lane's column-row chunks first, so the 24 chunks of the memory
  frame's last row hold the satellite lane's two-chunk output buffer full
  for about 15 cycles. Its drain stops while the satellite input goes on at
  a cell a cycle, and a column then completes its next chunk over a slot
  not yet drained. The argument in :doc:`architecture` that made the slot
  stall unreachable counts only a drain stopped by a full queue, which also
  stops the input. Of the first 40 seeds of the scenario, 13 fail.
- ``test-inpath colrow_wide_lanes-3``: the same case on another seed.

- ``test-top tables_bits_limit``: memory frames whose table set gives BITS
  15 (CLASS 0, 1 and 2, MODE 0 and 1) with a cell count of N / 15 (1,080
  short, 4,320 normal) end with CELL_COUNT and no ERR_CAUSE bit, where
  :doc:`interface` (Memory frames, Table sets) gives TABLE and
  ERR_CAUSE.TABLE, because the count does not differ from N / BITS and the
  set is not served. The cell input's admission knows N / BITS only for
  BITS 2 to 12 and takes every other BITS as a wrong count. The frame is
  not read and the frames after it decode as usual.
- ``test-top-large tables_bits_limit``: the same in the large build.
- ``test-top fields_bits``: the same cause for memory frames of BITS 1
  (16,200 cells, square QAM) and BITS 15 (rotated and square QAM), which
  end with CELL_COUNT instead of TABLE. The test's rotated frames of BITS 3
  and 9 end with TABLE as they should.
- ``test-top-large fields_bits``: the same in the large build.

Surviving mutants
-----------------

The deliberate test bugs of ``dv/mutants/mutants.tsv`` below are equivalent
to the design, so no test can catch them. ``make mutants-equiv`` proves ten
of them, and ``make mutants`` does not run those rows. M30 is waived and
survives ``make mutants``.

- ``mutant M07``: proved equivalent, unbounded, by ``make mutants-equiv``.
  The gap counter is also cleared whenever a cell waits at the FIFO head, and
  a frame enters assembly only with its frame-start cell at the head, so the
  counter is zero at every frame's first cell either way.
- ``mutant M19``: proved equivalent, unbounded, by ``make mutants-equiv``.
  The lane writes its loss marker flag in the cycle it leaves the idle state,
  before any state reads it, so its reset value is never observed.
- ``mutant M21``: proved equivalent, unbounded, by ``make mutants-equiv`` in
  the large and the small build. The syndrome skip flag is read only while the
  syndrome stage holds a frame, and accepting a frame writes it, so its reset
  value never reaches an output. The miter cuts out the unit's sub-blocks, as
  :doc:`verification` describes, so the proof covers ``mgz_bch``'s own logic
  for any behaviour of those blocks. It relies on the key-equation stage
  reading its syndromes only with its load and on a list RAM taking write
  data only with its write enable, which are read off ``mgz_bch_bm.sv`` and
  ``mgz_ram_1r1w.sv`` and not proved.
- ``mutant M26``: proved equivalent, unbounded, by ``make mutants-equiv`` in
  the large and the small build. The search's fail flag is read only with its
  done pulse, and the cycle that raises done also writes the flag, so its
  reset value never reaches an output. The miter compares the flag only with
  done and cuts out both Chien blocks. A second proof (``fail_read``) shows
  that ``mgz_bch`` reads the flag only with done.
- ``mutant M47``: proved equivalent, unbounded, by ``make mutants-equiv`` for
  row stores of 12 LLRs and of one LLR a beat. A flush writes the partly
  filled staging word, and the mutant leaves that word marked valid after it.
  Only a second flush reads the flag before a clear or a beat rewrites it,
  and the parity unit flushes once per closed frame, each frame after its own
  clear. The miter assumes this of the row store's inputs, and the row
  store's bound checker asserts it in every simulation, so that part rests on
  the simulations and on this reading of ``mgz_bitdi_parity.sv`` and
  ``mgz_bitdi_queue.sv``, not on a proof. The miter also cuts out the row
  store's RAMs.
- ``mutant M48``: proved equivalent, unbounded, by ``make mutants-equiv``. The
  mutant also sets bit ``COLUMNS`` of the covered-column vector, which lies
  past its end, and a write past the end of a packed vector has no effect.
  The miter cuts out the geometry check and the boundary store, whose inputs
  it compares in every cycle, and reads both copies with synchronous resets
  (:doc:`verification`).
- ``mutant M52``: proved equivalent by ``make mutants-equiv``. The demapper's
  scaling stage loads its weight while the bit is unused as well, and an
  unused bit's output is forced to zero. The miter assumes that the
  demapper drives the stage's valid flags and use flags as
  ``mgz_demap.sv`` does, which is read off that file and not proved.
- ``mutant M58``: proved equivalent by ``make mutants-equiv`` under an
  assumption. The mutant sets the output stage's rotated flag at reset, and
  the first beat after a reset clears it unless that beat is a cell. The
  miter assumes that no cell comes before a header after a reset, which the
  cell input's bound checker asserts in every simulation
  (``lane_beats_in_order``) but no proof covers.
- ``mutant M61``: proved equivalent by ``make mutants-equiv`` for one cycle
  of the bit deinterleaver's own logic from any common state. The largest
  basis reach of 256-QAM (136) fits the mutant's 11 bits as well as 13.
- ``mutant M76``: proved equivalent, unbounded, by ``make mutants-equiv``.
  The mutant sets the fill's any-read flag at reset. The flag is read only at
  the end of a record's issue, and the start of every issue clears it, so its
  reset value is never observed. The miter compares every output of
  ``mgz_tdi_fill`` in every cycle. It starts both copies from one state, so
  the data registers that reset leaves alone are alike in both, as they are
  in one design.
- ``mutant M30``: waived as equivalent. ``scaled > MAG_MAX`` and
  ``scaled >= MAG_MAX`` both give ``MAG_MAX`` when ``scaled`` equals it.

No mutant of the sequencer, the pool, the common FIFO or the register block
survives, and of the demapper only M52, which is proved equivalent (``make
mutants MUTANT_UNITS="seq pool demap cellin common"``: 33 killed, M07, M19,
M52 and M58 left to their proofs).

One mutant (M30) is waived on a written argument. The proofs are SymbiYosys
miters, not eqy or mcy runs, because eqy matches the two designs' state and
cuts its partitions there, which no reset-value mutant survives, and with
every state left unmatched its run did not finish in 8 minutes. A whole-unit
miter of the BCH unit did not finish either. With the Chien search inside,
property-directed reachability stopped at a 10-minute limit and k-induction
was stopped after 12 minutes, which is why the BCH miters cut the blocks that
the mutated line leaves alone. Property-directed reachability on the
satellite lane took 228 seconds for M07 and over 10 minutes for M19 on a
loaded machine, so those miters carry helper invariants and are proved by
k-induction as well.
Each mutated line of M07, M19, M21, M26, M47, M48, M52, M58, M61 and M76 is
redundant logic, and none is removed to make its row disappear.

Weaknesses
----------

These do not fail a test today.

- Apart from the register tests, the top-level tests mostly read fields by
  bit ranges typed into the code rather than by the testbench package's
  masks, so ``make test-header`` does not cover those ranges.
- ``make lint`` reads each build with its bound checkers, so a design signal
  that only a checker reads is not reported as unused. A second Verilator
  run of each build without the checkers would report it, at about the CPU
  time of the present runs again.
- The bit deinterleaver holds a header until the column-row frame before it
  on the same lane has left the column delay line, and the demapper gives the
  backlog back by refusing header and table beats. No cell is refused, so the
  input rate holds, but such frames start up to 6 cycles later. In ``make
  test-top-input_rate TB_CONFIG=large`` each input refused 20 header or
  table beats while the other lane's frame was in assembly, and in
  ``input_rate_short`` 110 in either build.
- In the small build with both lanes, seven of the eight back-to-back memory
  frames of ``input_rate`` wait for a slot, so the check of the gap between
  memory frames rests there on ``input_rate_memory``, which checks it on four
  frames in the small build (next item).
- In the small build the slot quota of stream 0 is two normal slots (QUOTA
  resets to ``SLOTS - 1`` and the limit is ``min(QUOTA, SLOTS - 1)``), so
  four of the nine frames of ``make test-top-input_rate_memory`` (frames 3,
  4, 7 and 8) are admitted only once the slot of the frame two ahead of them
  is freed after its output. The test takes a frame as held by the quota
  when the pool showed no room for its stream after the last cell of the
  memory frame before it. Such a frame is left out of the gap check, and its
  first cell must instead come at most 93 cycles after the room returns (at
  the memory's fixed read latency of 4 cycles). It came 89 cycles after it
  for each of the four, with gaps of 2,414 to 23,834 cycles, so the gap
  check covers the other four frames (65 to 71 cycles) in the small build,
  against all eight in the large build (65 to 71 cycles).
- Rotated frames: the LLRs of a rotated frame that ends with TABLE (a
  satellite frame, BITS other than 2, 4, 6 or 8, or a basis out of range) are
  not specified, and the input-path bench checks only that such a frame ends
  with TABLE.
- Rotated frames: a wrong Q pairing of one cell is usually corrected by the
  decoder, so ``rotated_pairing`` tells the pairing from its faults on bypass
  records. A Q left over from the previous frame changed 3 of its 11
  records in a trial with the model. ``rotated_reset`` had one cell read
  open when the reset came, and the cell-input bench bounds the cells sent
  ahead of a read-error abort (fewer than 400) rather than checking their
  exact number.
- The reference model finds the rotated raw metrics by two methods and
  requires them to agree, but does not check the widths of the demapper's
  intermediate values (doc/datapath.rst) against their bounds. Both methods
  and the input-path bench's own enumeration were written from the same
  specification.
- The demapper meets the clock with its rotated sums split over stages,
  because synthesis builds plain ripple adders where its estimate allows, and
  a 33-bit one misses with ideal clocks. The ideal-clock slack of the
  demapper moved by up to 150 ps between runs of similar RTL.
- A satellite frame of a rotated table set takes a pool slot for its whole
  length before it ends with TABLE, as the specification requires.
- No mutant row covers the bit deinterleaver's chunk queue of 64 entries.
  Its change is a depth constant, and the draw script takes no line from
  constants. M70 mutates the wrap of the common FIFO, of which the queue is
  an instance, and the other lines of the short-frame fix carry M62 to M69
  (:doc:`verification`).
- No mutant row was drawn from the lines that bound the input stalls inside
  a frame (the first-touch hold, the parity drain order and the spare
  closer for aborts).
- The hazard share at the top level takes the sequencer's own class of each
  idle cycle from its checker. The issue share is counted from hard-decision
  writes, apart from the sequencer's bookkeeping.
- The decoder fetches the next frame's descriptors ahead only behind a cap
  stop and a bypass pass, whose last pass is known when it is fetched. Behind
  a budget stop, a converged frame or a table error the window starts empty,
  so a hazard on the oldest entry of the next frame's first layer can cost a
  cycle that a full window would hide.
- After frames of a code with high-degree layers, back-to-back frames of a
  low-degree code keep the long write-back latency until a gap in issue (the
  first short rate-1/4 frame after normal rate-9/10 frames stalls 22 cycles in
  the large build, ``make test-decoder-hazard``). Write-back is one write a
  cycle in issue order and issue is one circulant a cycle, so the backlog
  drains only in cycles without issue. Removing it needs a write-back faster
  than issue, which the single write port of the APP memory does not give.
- The sequencer never restarts the frame behind a converged frame. A restart
  would be needed only for a frame stopped at its cap or budget while the
  result of its previous iteration was still pending. Every iteration reads
  the group of the previous iteration's last write, so it ends no earlier
  than that write lands, and the result is known in the cycle after it,
  which is the earliest cycle of the stop decision. That condition is the
  assertion ``a_back_no_speculation`` (the frame behind the front one has at
  most its last iteration pending), which runs in the sequencer's bound
  checker in every simulation and in the hazard proof. That proof is bounded
  (see the formal line below), so the argument above, not the proof, covers
  frames longer than its depth. The harness states the argument as helper
  invariants for k-induction (``ITERATION_HELPERS``), which hold to depth 10
  but are not yet inductive. Should the result latency grow, the stop
  decision must wait for the result instead.
- The hazard harness's write-back environment holds 16 writes. In the small
  build a stopped frame can leave a run of four circulants, 16 quarter
  writes, unwritten behind it while the next frame issues, so a trace longer
  than the bound of 18 cycles can overflow the environment and fail
  ``a_env_room`` without any fault in the sequencer. An induction run of
  the small build stopped on ``a_env_room`` in such a state, and counting
  shows that up to 32 writes can be outstanding there (at most one run
  per group and four descriptors a list, for the back and the front frame).
  No trace from reset was run to show it. The bounded proof does not reach
  it, and a complete proof would need an environment of 32 entries.
- The hazard harness's environment may report an iteration end in the cycle
  of a table-error squash, and the squash does not clear its hard-decision
  delay line, so a late notice could count against the next frame taken and
  move that frame's report. This was read off the harness and not confirmed
  by a trace. It bears on how far the bounded proofs model the decoder, not
  on the RTL.
- The demapper gives back a backlog only between frames, so 15 cycles of
  bit deinterleaver stall inside a frame refuse a cell. Of the three stalls
  left inside a frame (:doc:`architecture`, Cells refused inside a frame),
  two have cases that the written bounds do not close. Both lanes closing
  a strided band of ``Q = 135`` together, each with its next frame
  started, leave 270 parity chunks for about 265 push slots before the
  earlier next frame's parity, so its parity beat may be held for some
  cycles. That case was not run, and its figures are worked out, not
  measured. Two frames aborted after their table words back to back behind
  such a drain hold the input at the second abort, worked out as up to
  about 70 cycles, which refuses cells only if the other lane sends them
  meanwhile. In the input-path bench's ``abort_behind_drain_lanes`` at full
  pool rate (seed 110) such second aborts on both lanes held the input for
  42 cycles in all and refused 8 cells of the other lane. The records
  stayed right, and cells refused there wait in the satellite FIFO or the
  memory lane.
- A lane's drain with its next strided frame started takes turns with the
  other lane's strided reads inside a frame, so that those reads keep ahead
  of their writer. Beside a strided band of the other lane of more than
  ``65 + b / 2`` chunks, where ``b`` is the beats that lane brings before the
  deadline, the written bound leaves part of the drain for after the next
  frame's first parity beat (35 chunks and about 70 cycles of held input at
  ``Q = 135`` and ``b = 0``). No bench scenario reaches that case, and the
  figures are worked out, not measured. The reader's own bound meets its
  writer's pace with no margin when the drain's lane is idle, and rests on
  the count in :doc:`architecture` and on ``drain_beside_strided``.
- The bound checker's assertion on the spare closers (only an abort waits in
  a lane's spare closer) restates the condition under which the queue writes
  the spare closer, so it cannot fail on a fault in that condition. The
  unit bench's reference of frame ends and the runs with aborts behind a
  drain check the behaviour instead.
- The row store's word constants (12 LLRs a word) are defined twice, in the
  bit deinterleaver's package (``ROW_WORD_LLRS``) and in the row store
  (``WORD_LLRS``), so a change to one must be made in the other.
- The first-touch hold stops new picks while the chunk queue holds 48
  chunks or more and the issue window holds an untouched group, which costs
  the decoder issue cycles only then, non-first-touch circulants included.
  No test raises it at the top level or measures that cost. The largest
  chunk-queue count seen at the top level is 13 (``input_rate_onepass``,
  ``TB_CONFIG=large``), so the bound of 52 that ``a_queue_bound`` asserts
  rests on the count in :doc:`architecture`, not on a run that reaches it.
  The decoder bench raises the hold at random in a quarter of the cycles
  (``make test-decoder``, run ``large-hold``), and the hazard proofs hold
  it off.
- The bit deinterleaver's parity word queues cover a drain of about 160
  cycles after a close for the fastest frames (short 8PSK and 16APSK 2/3,
  ``Q = 15``). That the drains stay below it is measured, not proved. At most
  four words were queued in the unit bench at full pool rate
  (``test-inpath``), and no cell was refused in ``input_rate`` with both
  lanes busy. The column-row drain with both lanes sharing the chunk queue
  was not worked out, and it fails (``colrow_wide_lanes`` in Failing tests).
- A column-row frame with one parity group completes a word with every LLR,
  so behind a long drain it could reach its own close with its own words still
  queued. Those words keep landing during its drain by design, but no bench
  run reaches the case (the bench counts it and found none).
- The column-row slot-full stall and the boundary store's full-store wait were
  removed as unreachable. The bound checker asserts in every simulation that
  no chunk completes over a full slot and that a piece needing a store entry
  finds one. Both rest on the bench runs and on the argument in
  :doc:`architecture`, not on a proof, and ``colrow_wide_lanes`` (Failing
  tests) completes a chunk over a full slot. A held cell step also writes its slot,
  so that slot must be empty in every cycle of the hold, which the same
  assertion covers.
- At the BCH decoder's ports a Berlekamp-Massey length above ``t`` cannot be
  told apart from a failed root count, so the length check is tested on the
  Berlekamp-Massey stage alone, with syndrome sets drawn directly
  (``tb_bch_bm`` in ``make test-bch``).
- ``sat_overflow_rate`` fills the satellite FIFO at the stated clock rates
  with dropped one-cell frames, and ``sat_overflow_loss`` by stopping the
  core clock. No top-level test fills it with frames cut short back to
  back, and the core cycles that ``sat_overflow_rate`` prints for each
  frame start dropped at the FIFO head (``DROP RATE``) are not checked
  against :doc:`interface` (Overflow).
- Under Verilator 5.052 each call of the cell-input bench's ``sat_send``
  made from a loop, after the loop's first, loses its first cell, and a
  reduced case shows the same for any task that ends by writing ``tvalid``
  low with a nonblocking assignment. The bench's tests call it as separate
  statements, and ``sat_crossing_loss_counts`` sends its lists of frame
  starts from one loop (``sat_send_starts``) and fails unless the port saw
  every cell it sent.
- The random mixes see neither a satellite frame's admission decision nor
  the freeing of a slot, so they check the cause of a drop (NO_SLOT or QUOTA)
  only where the port times bound the stream's slots on one side of its quota
  (``dv/tb/README.rst``), and accept either cause for the other drops. They
  take a slot as free 1,000 cycles after its record's last write response,
  which :doc:`interface` does not bound. In the small build a satellite
  stream that holds two of the three slots gets QUOTA drops only, so
  ``random_full`` starts the satellite lane once the memory lane holds two
  slots, to reach NO_SLOT there.
- The last-pass tests (``last_pass_*``) expect each record within 3,700
  cycles of its frame's last cell plus 10 cycles for every circulant of
  every pass. The specification gives no such latency, so this bound is the
  testbench's own allowance, about three times the drain, BCH and record
  times. A frame's last cell is timed at its last read request, and the
  tests cannot see from the ports that the final layer's entries issue out
  of order. They use one code of their own and one seed each.
- The parity-check invariant (every frame reported as converged satisfies
  all parity checks of its code, checked with galois on the words read back
  from the pool) is checked on the nine frames of ``modes_parity``, which
  cover seven of the 22 team codes. The other top-level tests compare the
  hard decisions with the model bit for bit and do not run the galois check.
- The coalescing timeout is judged against the record's last write response
  with a margin of four cycles, because the completion itself is not seen at
  the ports.
- The unit benches other than the RAM bench run the flop mapping of the RAM
  wrappers only, so the macro models are simulated in the whole design by
  the four tests of ``make test-top-macros`` and ``make
  test-top-macros-large`` alone. The flop mapping gives unknown read data
  outside its instance's contract in simulation, so a consumer that relies
  on more fails its bench, but Verilator and the simulator's two-state runs
  turn that unknown value into random bits, which a narrow word can match by
  chance. The top-level runs hold ``mgz_top`` in two states as the unit runs
  do, so only ``make sim-ram`` and the gate-level runs see it as unknown.
- No make target compiles or reads ``include/mgz_regs.h``. The benches type
  the register map in from :doc:`interface`, so the header's offsets, masks
  and release value (``MGZ_VERSION_VALUE``) are not checked against it.

- The gate-level runs (``make gate-reset``, ``make gate-sim``) run outside
  CI, on the small build's synthesized netlist only, not on a routed one and
  not on the large build. Both pass. That netlist was not proved equal to the
  RTL.
- The RAM wrappers give the macros' own read contract. In the macro mapping
  only the boundary store data keeps a hold register, as wide as its 144-bit
  word, because its update waits with the read data while the output buffer
  is full, and the pool's hard-decision banks keep a copy of their write
  data, because a register readback may read the group that the decoder
  writes in the same cycle. A memory with a holding output or a write-through
  read would not need them. The kit's own Verilog models of the macros are
  not used, because the fakeram ones OR the write data into the word and
  that of fakeregfile_64x64 has the one-port fakeram pins.
- Time and cell deinterleaver, as a unit:

  - Its memories take 256 macros (``make pnr-tdi``). The two FEC buffers
    are 128 macros of 256 x 64 bits, and the corner-turn ring 128 register
    files of 64 x 64 bits in front of transposers of about 6,100 flops. The
    wrapper picks these shapes, and a design on the 256 x 256 macros was not
    tried.
  - The corner-turn ring holds exactly two bands of 8,192 cells and frees a
    band only after its whole read-out, so a copy with such bands (N_c of
    512 or 2,048) runs at 0.98 beat a cycle. This was measured in the write
    side's own harness, not by a committed test.
  - With 32 write bursts awaiting their responses, the write channel keeps
    one beat a cycle only while responses return within about 128 cycles.
    With random in-order responses of up to 200 cycles it fell to 0.52 to
    0.64 beat a cycle in the same harness.
  - The control keeps up to four error events in a queue that has no guard
    against overflow. Overflow needs more than one error event a cycle for
    several cycles in a row, which the take, write and fill sides cannot give
    at their rates, but no check shows it.
  - ``mgz_tdi_blocks`` needs STREAMS to be a power of two, and the address
    generator trusts its job, which the take checks keep legal.
  - The LPDDR model has no bank busy times, read-write turnaround or shared
    data bus, so the read latency under load comes only from queueing.
  - The unit bench's lane never ends a lock in the cycle of the take, which
    the specification allows, and no test reaches the withdrawal of a fill
    job that still waits for the fill side (``mgz_tdi_blocks.sv``, the drop
    of a held job).
  - The read-out runs one FEC block at a time, so the cell input must hold
    an ADMIT until the previous FEC block's last cell is taken (:doc:`tdi`).
    The unit's checker asserts this rule, and the cell input that must keep
    it is not built yet.
  - The unit's checker compares the generator words and the loaded flag at
    the take's answer, while the unit samples them two cycles earlier. The
    specification does not say when they are read, so a change between the
    two would fire the checker without a fault.
  - After a copy fails short inside its last band, the drain of that band
    reads ring words past the copied ones, which may already belong to the
    next TI block. Those beats are dropped, and no test shows that the next
    TI block is unharmed while its copy overlaps that drain.
  - The bench's tests of COLS above 8 rely on a fired checker assertion
    ending the run, so a failure shows only for the first such test. The
    short-copy tests bound the failed TI block's write bursts from above
    only, because bands completed before the short end may be written.

- :doc:`interface` gives no rule for a code whose DESC_BASE + DESC_COUNT
  passes the 16,384 entries of the descriptor store. The sequencer reads
  such a list on from entry 0, while a register write is refused only
  inside ``[DESC_BASE, DESC_BASE + DESC_COUNT)``, so the entries it reads
  from 0 on can be rewritten while its frames are in flight (found by
  reading the sequencer and the register block; ``fields_edges`` checks
  the refusal side only).
- K_BCH has no stated range and is not checked. A K_BCH above K makes the
  BCH decoder read hard decisions past the frame's own groups, which
  belong to other frames, into the record, and one above 65,408 makes the
  record's write run 16 bytes into the next record (found by reading).
- A DESC_WR written at or above DESC_SIZE, or a DESC_SIZE lowered below
  DESC_RD while the ring is in use, makes the engine read descriptors
  without meeting the write index, and an OUT_SIZE lowered below OUT_WR
  makes it write records past the ring. :doc:`interface` gives no rule for
  indices outside their ring (found by reading).
- The reference model takes the cell count of a memory frame as
  ``N // BITS``, so for a BITS that does not divide N (7 or 11) it accepts
  the rounded-down count and gives TABLE, where :doc:`interface` gives
  CELL_COUNT. No test depends on it. A rotated table set of BITS 1 stops the
  model with a division by zero.

Missed targets
--------------

- Clock of the time and cell deinterleaver: the synthesis step of ``make
  pnr-tdi`` on the final RTL meets 2,222 ps at the estimate (+58 ps) and
  with ideal clocks (+7 ps), and its layout meets it at both corners. A
  ``make synth-tdi`` run of nearly the same RTL missed with ideal clocks by
  72 ps, and earlier ones by 83 to 246 ps, in the corner turn from its drain
  state (``drain_busy_q``) into the next read's lane offsets and on paths
  that were then registered apart, so the ideal-clock figure is not firm.

- Flops: the bit deinterleaver keeps its column gathers and slots in flops by
  design and holds 52,430 flops (the synthesis step of ``make pnr-bitdi``),
  against a target of 19,200. The parity word queues are among them, and
  their share was not measured apart.

- Formal: the decoder-hazard proofs are bounded (depths 15 and 18 at four
  column groups), not complete. ``abc pdr`` timed out after 15 minutes, and
  k-induction at depth 10 failed its induction step on
  ``a_back_no_speculation``, which rests on the iteration structure of whole
  frames. With that structure written as further helper invariants
  (``large_induct`` and ``small_induct`` in ``hazard.sby``, not run by
  ``make formal``), the base case holds to depth 10 in both builds, but the
  induction step still fails, now on ``i_front_passes``, which rests on
  the pass structure of whole frames (before the stranded-run mend it
  failed on ``a_env_room``). The 12-lane proof of
  the four-word shift covers the issue decode and the rotator, not the rest
  of ``mgz_ldpc``, which elaborates at 360 and 90 lanes alone.
- Formal: the deinterleaver's control proofs are bounded, at 18 cycles with
  two streams (``tdi_order``) and 26 with one stream that always has pool room
  and a ready fill side (``tdi_deep``). No induction or ``abc pdr`` run was
  tried. They state safety only, so a control that stops offering or filling
  passes them, and they do not check that a withdrawal happens only when
  another stream's FEC block could go instead, nor the round-robin fill
  choice, nor the count and timing of error events.
- Formal: of the pool's eleven properties, only ``a_alloc_answer`` and
  ``a_grant_range`` are proved complete (``pool_answer``). The ownership,
  decoder-order, BCH-order and output-order proofs stay bounded at depths 14,
  10, 11 and 12 (``make formal``). The harness holds helper invariants
  that tie the pool's chunk, decode and order queues and done lists to the
  checker's record of each frame, checked bounded at depth 8
  (``pool_invariants``), but the induction step with them did not finish:
  the ownership step at depth 1 was stopped after 16 minutes without an
  answer, and the order step after 20 minutes (:doc:`verification`).
- The pool proofs hold flush, pause and bypass off, keep frame fields other
  than stream, lane, size and a 4-bit index at zero, and leave the stores, the
  readback window and the first-touch and hard-decision ports idle. The same
  properties run in simulation with flush on, where a flushed frame may leave
  without a sign at the pool's ports and is then no longer followed.

- CI time: ``.ci/run`` on a clean clone of the final tree, confined to two
  cores (``taskset -c 2,3``) with an empty home directory, passed in
  5,922 s (98.7 minutes) with 10,026 s of user and 649 s of system time.
  ``make test`` passed 2,373 tests and failed the 6 listed above, and
  coverage gave 99.6% of lines and 99.1% of branches. That misses the
  limit of 80 minutes, and the aim of 30. On two cores the run cannot end
  within 80 minutes while its CPU time exceeds 9,600 s. ``make formal``
  ends last (5,762 s into the run), because its proofs run one after
  another and ``tdi_order`` and ``tdi_deep`` took 2,274 s and 2,335 s,
  and ``make test`` ended at 4,599 s. An earlier tree with nearly the
  same work took 71.7 minutes (:doc:`verification`), so the figure also
  moves with the machine's speed.
- Clock: every unit and both whole builds meet 2,222 ps at the synthesis
  estimate of the laid-out block (README, Synthesis), the BCH decoder with
  4 ps and the whole small build with 5 ps to spare. With ideal clocks and
  no repair the whole small build meets (+14 ps, ``make
  synth-top-small``), and the whole large build misses by 85 ps (``make
  synth-top``). Its failing paths run from the cell input's admission
  state (``u_cellin.u_admit.state_q``) through the register block's write
  refusal, which compares the access with the admission of the same cycle,
  into the write enables of the MODCOD map (``u_regs.u_bank.modcod_q``),
  over nets of 60 and 90 loads that the synthesis leaves unbuffered. The
  register block and the cell input are unchanged since a run of the same
  build that met by 63 ps, in which only the bit deinterleaver's
  column-row frame length check differed, so the miss comes from the
  synthesis' different structure of nearly the same design. Taking the
  global, map and stream writes before the refusal, since those regions
  are never refused, gave +42 ps, but the register block's layout with
  that change missed by 58 ps at the slow corner on the port path from the
  cell input's code slot (``cellin_regs_code_slot``) to its code bank
  (``regs_cellin_code_bank``), which the change does not touch, so it was
  not kept. Two units miss with ideal clocks under the port budgets of
  ``syn/mgz.sdc``: the pool by 62 ps (the cell input's frame request
  ``cellin_pool_alloc_req`` into the subslot status ``sub_status_q``, a
  port path that no split of the cycle between the two units fits) and the
  time deinterleaver on earlier runs (its own item above). In the whole
  builds the synthesis leaves nets of more than about 40 loads unbuffered
  for the layout, and its ideal-clock timing counts them so, which a unit
  run of the same RTL does not do to the same extent. A change in one unit
  can therefore move the worst whole-build path into another unit, and
  whole-build figures have moved by tens of picoseconds between runs of
  nearly the same RTL, so margins of this size are not firm. Every layout
  run meets the clock at both corners after routing (README, Layout).
- Port budgets: the connections closest to their budget are the cell
  input's frame request to the pool (above), the pool's frame offer that
  the sequencer takes into ``seq_regs_desc_rd_valid`` (+5 to +8 ps at the
  estimate), the bank check that runs from the cell input's code slot and
  table set through the register block's lookup and back into
  ``cellin_pool_alloc_valid`` within one cycle, and ``seq_ldpc_squash``
  through the LDPC core into its notices (+13 ps). Registering one side of
  each would give margin. The budgets count no wire delay between units,
  and the block's own outputs keep a minimum output delay of 5% of the
  period, so they promise no hold margin to the far side.
- Clock, bit deinterleaver: re-timing the whole small build's netlist
  outside synthesis (``make synth-top-small-paths`` with
  ``PATH_UNITS=u_bitdi``), which buffers no wide net, gives the column-row
  unit's path from its delay line's valid flags (``delay_valid_q``)
  through its stall into its place registers (``place_q``) at -50 ps. The
  columns in use are a registered mask, and neither the slot enables nor
  the input stage's lane position and flag registers take the stall, but
  the input stage's stall still takes the column-row stall after the
  unit's own advance net (about 240 loads in the unit run), and it still
  gates the beat and configuration registers of that stage.
- Input rate: back-to-back memory frames reach the demapper without an idle
  cycle (``make test-cellin``, ``mem_back_to_back_frames``), but each frame's
  header and 64 table words still travel in the cell stream, so 65 cycles
  between frames carry no cell (1.2% of a normal 4096-QAM frame, 4.6% of a
  short one). Sending them on a side port into a second table register set
  needs the bit deinterleaver to hold a second set too. Behind a column-row
  frame the next header also waits for the column delay line (see the first
  weakness), so memory frames on the memory lane alone came up to 71 cycles
  apart in both builds (``make test-top-input_rate_memory``). That test
  leaves the cycles of a gap in which a beat was refused out of its bound of
  65, so it passes with these gaps.
- Accuracy: the 0.3 dB bound is measured on the reference model
  (``make accuracy``), which the decoder matches bit for bit on every tested
  frame, and not on RTL simulations of 500 frames a point. It is measured
  for QPSK on the short rate-1/2 and rate-9/10 codes only, which the
  requirement names, and runs outside CI.

Layout
------

Every layout run in the README passes its criteria (README, Layout). The settings that some runs needed and the
weaknesses of what the runs prove are these.

- Whole small build (``make pnr-small``): it passes only at 35% utilization
  with 6 um macro halos. At 45% with 2 um halos global routing stopped with
  448,842 tracks of overflow on 5.3% of the die, worst at 333% in the
  channels between the check-message RAM's macros. The run needs up to 13 GB
  of memory.
- LDPC core (``make pnr-ldpc``): it passes only at 35%
  utilization with 6 um halos around its 679 macros. At 45% with 2 um halos
  (the other units' setting) global routing stopped with 25,023 tracks of
  overflow on 1.4% of the die, and at 35% with 2 um halos with 12,777 on
  0.9%, worst at 149% beside the signal pins of the edge-sign RAM's tightly
  packed macros.
- Each unit run takes its reset input as asynchronous (a false path), so the
  release of the reset from the top's synchronizers is timed only in the
  whole small build. Recovery and removal inside a
  unit are timed from clock tree synthesis on.
- The references of the cell input, the register block, the bit
  deinterleaver, the pool, the LDPC core and the BCH decoder hold x, so their equivalence
  checks take such a value as any value. Most are
  the unreached defaults of full case statements and if-else chains. The
  pool reads its slots' output words by a 3-bit slot number over six slots
  (``u_llr.read_word_p1``, ``u_hd.read_word_p1``), and the bit deinterleaver
  and the pool's queue reads (``decode_second``, ``order_bch_entry``) index
  past the end in the same way, which simulation gives as x. The 1r1w RAM
  wrapper picks a row of three macros by a 2-bit row number in the LDPC
  core's APP and check-message RAMs (``macro_rd_data``, which reaches
  ``fresh_rd_data``). The BCH
  decoder's error-list flops (``mgz_ram_1r1w``, 24 words and a 5-bit index)
  leave their unused addresses x, although the decoder never reads past
  the list and its bound checker asserts so. The sequencer's reads through
  all 256 group numbers leave no x, and its check, like those of the output
  unit and the demapper, compares x strictly.
- The demapper's reference holds x too: its 36-entry output queue reads a
  RAM wrapper of 36 words by a 6-bit index, which the reference cannot bound,
  so ``make pnr-demap``'s equivalence takes that read past the end as any
  value. The queue's pointers wrap at 36.
- The layout's constraints count port delays from the clock pin of one of
  the block's registers, so they assume that the neighbouring units' clock
  arrives with that register's latency. Skew between units is not modelled.

Features not built yet
----------------------

- Column-row mode with parity reordering is served only for the DVB-S2 shapes
  (two parity columns without twist, ``Q <= 72``), as the specification lists.
- The hardware time and cell deinterleaver is built and tested as a unit
  only (``rtl/tdi``, :doc:`tdi`). Neither build lists it, so the block has no
  LPDDR port yet. Still to come are its registers (per-stream region and
  COLS, the generator words, the TI counters, the DDR_WRITE and DDR_READ error
  codes and interrupt causes, and VERSION 0x00010200), the cell input's
  changes (SOURCE memory time-interleaved, the take of TI descriptors, the
  copy reader on the system port and the lane's admission of offered FEC
  blocks), ``doc/interface.rst``, the C header, the top-level tests of both
  builds, the whole builds' synthesis and layout with it, and the README's
  release 1.2. The covering tests of design review rows R-36 to R-55 at the
  top level are therefore planned.
- The rest of the requirements' later work is not built: a second 360-lane
  core with per-stream completion reordering, baseband descrambling and mode
  adaptation to transport-stream and GSE output, and iterative demapping with
  decoder feedback.
