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

- Coverage: 89.3% of lines and 89.4% of branches against 90% (``make
  coverage``), from the RAM bench, the register bench in the large build and
  ``mem_qpsk``, ``sat_qpsk`` and ``both_lanes`` on the small top, on the RTL
  before the last merge. The other unit benches' coverage builds did not
  finish on the shared machine, so the run is incomplete.

  - ``coverage lines``
  - ``coverage branches``

- Cover points not hit by that run (``make coverage``). The record, error,
  reset and interrupt cases are reached by top-level tests that the coverage
  run does not include, and the pool cases by the pool bench, whose coverage
  build did not finish:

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
  and the pool's order queue head. The layout results are listed under
  Layout below.
- Input rate: back-to-back memory frames reach the demapper without an idle
  cycle (``make test-cellin``, ``mem_back_to_back_frames``), but each frame's
  header and 64 table words still travel in the cell stream, so 65 cycles
  between frames carry no cell (1.2% of a normal 4096-QAM frame, 4.6% of a
  short one). Sending them on a side port into a second table register set
  needs the bit deinterleaver to hold a second set too.
- Accuracy: the 0.3 dB bound is measured on the reference model
  (``make accuracy``), which the decoder matches bit for bit on every tested
  frame, and not on RTL simulations of 500 frames a point.

Layout
------

These runs of ``make pnr`` (README, Layout) miss a pass criterion or were
not run. The timing figures of a run that stopped early are those of the
flow's global-route report, worst over both corners.

- Cell input (``make pnr-cellin``): the router leaves 3,324 DRC violations
  (mostly M4 spacing and end-of-line rules), and 3,267 of the 3,321 that it
  reports lie inside or within 0.5 um of the 32 ``fakeregfile_128x64``
  macros, at their M4 signal
  pins beside the macros' own M4 supply stripes. The two
  ``fakeregfile_64x64`` macros have 6. Extraction then refuses the layout, so
  the final report and the equivalence check did not run. After global
  routing, setup slack is +297 ps and hold slack +24 ps (24,769 cells, 34
  macros). Moving tracks to the pins or keeping vias inside them did not
  lower the count.
- Registers (``make pnr-regs``): the router leaves 2,193 violations and
  unrouted nets, and 2,157 of the 2,163 that it reports lie inside or within
  0.5 um of the 32 ``fakeregfile_128x64`` macros; the eight ``fakeram7_2048x39`` macros
  have none. After global routing, setup slack is +198 ps and hold slack
  +11 ps (104,044 cells, 40 macros). The final report and the equivalence
  check did not run.
- Bit deinterleaver (``make pnr-bitdi``): the router leaves 5,652
  violations and unrouted nets, and 5,576 of the 5,587 that it reports lie
  inside or within 0.5 um of the 48 ``fakeregfile_128x64`` macros; the six
  ``fakeregfile_64x64`` macros have 4 near them. After global routing, setup
  slack is +583 ps and hold slack +14 ps (229,797 cells, 54 macros). The
  final report and the equivalence check did not run.
- Pool (``make pnr-pool``): 156,036 cells and 366 macros (270
  ``fakeram_256x64``, 96 ``fakeregfile_128x64``) on a 45% core. After clock
  tree synthesis the slow corner misses setup by 325 ps (TNS -140,223 ps),
  from ``chunk_rd_ptr_q`` to the output ``pool_regs_rb_ready``, and the
  register path from ``u_llr.read_slot_p1`` to ``u_llr.rb_data_p2`` (the
  slot and word choice of a readback behind the macros) by 192 ps. Hold misses by 692 ps (TNS -676,325 ps), from the input
  ``cellin_pool_alloc_req[157]`` to ``sub_frame_q[640]``. The clock tree
  reaches the registers about 0.98 ns after the clock port, and the port
  delays are timed against the clock at the port, so the port paths lose
  that latency on setup and gain it on hold; port delays on a virtual clock
  that follows the tree would model the neighbouring units. Global routing
  stopped with congestion (23,894 tracks of overflow on 14,634 gcell edges),
  so the pool was not routed, reported or checked for equivalence.
- In every run, the violations gather at ``fakeregfile_128x64``, whose M4
  pins cannot be reached within the rules, while ``fakeregfile_64x64`` and
  the ``fakeram7`` macros route nearly clean. The RAM wrappers pick the
  macro that tiles an array in the least area (``mgz_ram_pkg``), which is
  often that one, and every unit that has one fails the DRC criterion.
- LDPC core (``make pnr-ldpc``): not run. The runs above took the time, and
  at 335,000 cells it would not have finished in the time that was left.
- Whole small build (``make pnr-small``): not run. It has about 620,000 cells,
  and from the unit runs on the shared machine (the BCH decoder, 177,000
  cells after synthesis, took about 30 minutes) it would not have finished
  in the time that was left.
- Each unit run takes its reset input as asynchronous (a false path), so the
  release of the reset from the top's synchronizers is timed only in the
  whole small build, which was not run. Recovery and removal inside a unit
  are timed from clock tree synthesis on.
- The references of the sequencer and the BCH decoder hold x, so their
  equivalence checks take such a value as any value (``golden_x:
  dont_care``). The sequencer reads past the end of ``seen_q``
  (``mgz_seq_fetch.sv``) and ``touched_q`` (``mgz_seq.sv``), 180 entries
  indexed by 8 bits, and the BCH decoder reads past the 24 entries of a flop
  memory of ``mgz_ram_1r1w``. Simulation gives x on such a read. The cell
  input, register block and bit deinterleaver hold x as well, but their
  checks did not run.

Features not built yet
----------------------

- ``make coverage`` and ``make pnr`` are not part of CI. ``make coverage``
  needs coverage builds of every unit bench and of the small top on top of
  CI's own builds, which does not fit the CI time on a 2-core machine.
  ``make pnr`` runs a unit in 2 to 30 minutes on three cores. The gate-level
  test of the synthesized netlist has not been built.
- Column-row mode with parity reordering is served only for the DVB-S2 shapes
  (two parity columns without twist, ``Q <= 72``), as the specification lists.
- The bit deinterleaver keeps its column gathers and slots in flops by design,
  and has 47,338 flops in all (``make synth-bitdi``), not the tenth of the
  earlier 192,000 that was asked for.
- The behaviour of the PDK's fakeram and fakeregfile macros on a write cycle
  and on a read of the word being written is not defined by their Liberty
  files; the RAM wrappers assume that read data holds until the next read and
  that such a read returns the old word.
