Known issues
============

Every failing test, missed target and feature not built yet stands here with
its reason. The test runner accepts a failing test only if it is named in the
first list, in the form ``suite test``, and a surviving mutant only if the
second list names it as ``mutant ID``.

Failing tests
-------------

These top-level tests of ``make test`` fail:

- ``test-top input_rate_memory``: the 16APSK normal 3/4 frame in DVB-S2 style,
  whose parity column starts at its first row, follows the 8PSK normal 3/5
  frame on the memory lane, and the bit deinterleaver holds its first cells
  45 cycles (40 reach the demapper's input) while the 8PSK frame's last
  parity bands are read, as in ``test-inpath colrow_back_to_back-38``. The
  8PSK frame itself is held 6 cycles at the bit deinterleaver, which the
  demapper's queue absorbs; the cause is not found. In the small build the
  later frames also wait thousands of cycles for a slot.
- ``test-top-large input_rate_memory``: the same in the large build.
- ``test-top input_rate``: in the large build the bit deinterleaver holds
  the memory lane's 8PSK normal 3/5 frame in DVB-S2 style for 7 cycles,
  which the demapper's queue absorbs (the demapper takes every cell); the
  cause is not found. The small build passes.
- ``test-top-large input_rate``: the large-build run of the line above.
- ``test-inpath colrow_back_to_back-38``: a column-row 16APSK 3/4 normal frame,
  whose parity column starts at its first row, follows two 8PSK 3/5 normal
  frames on the same lane at full pool rate. Its first cells wait about 90
  cycles for the previous frame's held band and last parity band to be read,
  because both frames share the lane's parity readers and band slots. The run
  is kept out of ``sim-inpath``, which the mutant runs use.

Surviving mutants
-----------------

The deliberate test bugs of ``dv/mutants/mutants.tsv`` below are not caught
by the bench named in their row (``make mutants``). Each is equivalent to the
design, so no test can catch it.

- ``mutant M07``: proved equivalent, unbounded, by ``make mutants-equiv``.
  The gap counter is also cleared whenever a cell waits at the FIFO head, and
  a frame enters assembly only with its frame-start cell at the head, so the
  counter is zero at every frame's first cell either way.
- ``mutant M19``: proved equivalent, unbounded, by ``make mutants-equiv``.
  The lane writes its loss marker flag in the cycle it leaves the idle state,
  before any state reads it, so its reset value is never observed. The proof
  took under a minute on a quiet machine and 19 minutes on a heavily loaded
  one, where two other runs hit the 30-minute limit, so the target can fail
  on a loaded machine.
- ``mutant M30``: waived as equivalent. ``scaled > MAG_MAX`` and
  ``scaled >= MAG_MAX`` both give ``MAG_MAX`` when ``scaled`` equals it.
- ``mutant M21``: waived as equivalent, not proved. The syndrome skip flag is
  read only while the syndrome stage holds a frame, and accepting a frame
  writes it, so its reset value never reaches an output.
- ``mutant M26``: waived as equivalent, not proved. The search's fail flag is
  read only with its done pulse, and the cycle that raises done also writes
  the flag, so its reset value never reaches an output. A SymbiYosys miter
  closed its base case but not the induction.

This misses the rule of at most two waivers: three mutants (M21, M26, M30)
are waived on a written argument. The proofs of M07 and M19 are SymbiYosys
miters (``abc pdr``), not eqy or mcy runs, because eqy matches the two
designs' state and cuts its partitions there, which no reset-value mutant
survives, and with every state left unmatched its run did not finish in
8 minutes. Each mutated line of M07, M19, M21 and M26 is redundant logic, and
none is removed to make its row disappear.

Weaknesses found by probes
--------------------------

These do not fail a test today.

- With both lanes busy (``test-top-large input_rate``) the bit deinterleaver
  refuses 16 header or table beats of the memory lane while a satellite frame
  is in assembly, and the demapper in turn refuses 8. No cell is refused, so
  the input rate holds, but those memory frames start a few cycles later.
- In the small build with both lanes, seven of the eight back-to-back memory
  frames of ``input_rate`` wait for a slot, so the check of the gap between
  memory frames rests there on ``input_rate_memory``, which runs all nine
  frames and fails on the input holds listed with the failing tests.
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
  first short rate-1/4 frame after normal rate-9/10 frames stalls 23 cycles in
  the large build, ``make test-decoder-hazard``). Write-back is one write a
  cycle in issue order and issue is one circulant a cycle, so the backlog
  drains only in cycles without issue. Removing it needs a write-back faster
  than issue, which the single write port of the APP memory does not give.
- The converged-frame squash that restarts the frame behind it cannot be
  reached. It needs a frame stopped at its cap or budget while the result of
  its previous iteration is still pending. Every iteration reads the group of
  the previous iteration's last write, so it ends no earlier than that write
  lands, and the result is known in the cycle after it, which is the earliest
  cycle of the stop decision. No test reaches the restart, and the logic is
  kept in case the result latency grows.
- The bit deinterleaver's column-row slot-full stall is not reached by its
  bench. The input stops with the chunk queue, which also stops the drain, so
  the columns cannot get a whole row of chunks ahead of the drain; the stall
  stays as a guard.
- At the BCH decoder's ports a Berlekamp-Massey length above ``t`` cannot be
  told apart from a failed root count, so the length check is tested on the
  Berlekamp-Massey stage alone, with syndrome sets drawn directly
  (``tb_bch_bm`` in ``make test-bch``).
- The satellite FIFO can be filled from the ports only by stopping the core
  clock, so ``sat_overflow_loss`` is the only top-level test of OVERFLOW and
  runs outside the stated clock rates.
- Whether NONCONVERGED counts bypass frames and frames with an error code
  (both report STOP 3) is not stated, so no test checks it for them.
- The random mixes never filled the pool, so no satellite frame was dropped
  there and their check that each missing frame is counted was not reached.
- A top-level monitor once counted one APP-memory write per converged frame
  beyond the frame's committed hard-decision writes, which would mean that a
  write of the squashed speculative iteration lands. Hard decisions and
  records were not affected, and the current RTL was not checked for it.
- The coalescing timeout is judged against the record's last write response
  with a margin of four cycles, because the completion itself is not seen at
  the ports.
- The BCH bench's vector set (``dv/unit/bch/bch_vectors.py``) peaks at about
  17 GB of memory while galois builds the codes of the 65,535-bit field.
  ``.ci/run`` makes the vector sets alone before its steps start, and on the
  shared machine the out-of-memory killer still stopped the script twice when
  other work held the memory.
- A unit run in the simulator that ends without its closing line counts as a
  failure in ``make sim-<unit>``, so a mutant whose copy does not compile in
  the simulator would count as killed. The mutant runs do not check
  separately that each copy compiled.

Missed targets
--------------

- Formal: the decoder-hazard proofs are bounded (depths 15 and 18 at four
  column groups) and the pool proofs are bounded (depths 14, 10, 11 and 12,
  ``make formal``), not complete; k-induction did not finish on the hazard
  proof. For the pool, property-directed reachability did not finish in
  ten minutes, and the harness sees only the pool's ports, so no inductive
  invariant of its queues is available. The 12-lane proof of the four-word
  shift covers the rotator only, because ``mgz_ldpc`` elaborates at 360 and
  90 lanes alone.
- The pool proofs hold flush, pause and bypass off, keep frame fields other
  than stream, lane, size and a 4-bit index at zero, and leave the stores, the
  readback window and the first-touch and hard-decision ports idle. The same
  properties run in simulation with flush on, where a flushed frame may leave
  without a sign at the pool's ports and is then no longer followed.

- CI time: ``.ci/run`` now runs its steps side by side and includes ``make
  coverage``, but it has not been timed to completion on two cores. The one
  timed run on two loaded cores was stopped after 32 minutes in ``make
  test``, whose decoder builds then compiled at ``-O1`` (since changed), so
  the 80-minute limit and the 30-minute aim are not shown. The previous CI,
  without coverage, took 77.6 minutes there.
- Coverage: 89.3% of lines and 89.4% of branches against 90% (``make
  coverage``), from the RAM bench, the register bench in the large build and
  ``mem_qpsk``, ``sat_qpsk`` and ``both_lanes`` on the small top, on the RTL
  before the last merge. The other unit benches' coverage builds did not
  finish on the shared machine, so the run is incomplete. ``make coverage``
  now reuses the coverage builds of ``make test`` and runs a larger
  top-level set, but it has not been run to completion.

  - ``coverage lines``
  - ``coverage branches``

- Cover points not hit by that run (``make coverage``). The top-level set of
  ``make coverage`` now holds tests that reach the record, error, reset and
  interrupt cases (from their records and responses in the simulator), and
  the pool bench, which may reach the pool cases, is now part of the run, but
  none of this is confirmed by a finished coverage run. No top-level test
  makes a frame with a wrong cell count or an invalid code, so
  ``cp_error.cell_count`` and ``cp_error.code_invalid`` stay unreached at the
  top level; the cell input bench checks both codes.

  - ``coverage cp_bypass.bypass``
  - ``coverage cp_stop.budget``
  - ``coverage cp_stop.cap``
  - ``coverage cp_stop.none``
  - ``coverage cp_bch.corrected``
  - ``coverage cp_bch.failed``
  - ``coverage cp_error.cell_count``
  - ``coverage cp_error.cell_read``
  - ``coverage cp_error.code_invalid``
  - ``coverage cp_error.table_error``
  - ``coverage c_write_stall``
  - ``coverage c_read_error``
  - ``coverage c_write_error``
  - ``coverage c_reg_refused``
  - ``coverage c_reg_decerr``
  - ``coverage c_irq_error``
  - ``coverage c_core_reset_busy``
  - ``coverage c_sat_reset_busy``
  - ``coverage c_decode_behind``
  - ``coverage c_abort_regrant``

- Clock: every unit and both whole builds meet 2,222 ps at the synthesis
  estimate of the laid-out block, the whole large build with 29 ps and the
  whole small build with 1 ps to spare (``make synth-top``,
  ``make synth-top-small``; the README lists every unit). The netlist's own
  ideal-clock slack misses in the demapper (-247 ps, weight product), the
  register block (-175 ps, statistics increment), the cell input (-138 ps,
  read credit check) and the bit deinterleaver (-62 ps, column-row stall into
  the input stage), and in the whole builds by 204 ps (large, demapper) and
  239 ps (small, sequencer descriptor fetch). The whole builds were last
  synthesized before the final changes to the bit deinterleaver's close logic
  and the pool's order queue head. No layout has been run.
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

- ``make pnr`` is not part of CI. ``make pnr``, the equivalence check of
  routed netlists and the gate-level test have not been run.
- Column-row mode with parity reordering is served only for the DVB-S2 shapes
  (two parity columns without twist, ``Q <= 72``), as the specification lists.
- The bit deinterleaver keeps its column gathers and slots in flops by design,
  and has 47,338 flops in all (``make synth-bitdi``), not the tenth of the
  earlier 192,000 that was asked for.
- The behaviour of the PDK's fakeram and fakeregfile macros on a write cycle
  and on a read of the word being written is not defined by their Liberty
  files; the RAM wrappers assume that read data holds until the next read and
  that such a read returns the old word.
