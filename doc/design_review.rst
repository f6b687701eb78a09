Design review
=============

The architecture was reviewed before design work by reviewers who had only the
requirements and the plan, and a second reading of the plan added cases
R-15 to R-18. The changed plan for the bit deinterleaver, which moves its
parity tiles and boundary store into RAM, was reviewed against the
requirements by working concrete cases through it, which added R-19 to R-21,
and again by a reviewer who had only the requirements and the changed plan,
which added R-22 to R-25. Working the plan for the parity word queues through
its frame boundary added R-26, and a reviewer who had only the requirements and
that plan added R-27 to R-29. The plan for rotated constellations was
reviewed twice by reviewers who had only the requirements and the plan, which
added R-30 to R-32 and then R-33 to R-35. The plan for the time and cell
deinterleaver over an LPDDR port was reviewed three times by reviewers who
had only the requirements and the plan, which added R-36 to R-40, R-41 to
R-52 and R-53 to R-55.
Each row gives the case that failed on the plan, its severity, the fix now in
the specification, and the test or run that covers it. A
covering test marked *planned* does not exist yet and is listed in
:doc:`known_issues`.

.. list-table::
   :header-rows: 1
   :widths: 6 38 10 26 20

   * - id
     - failing case
     - severity
     - fix
     - covering test or run
   * - R-01
     - One pending bit per column group was shared by consecutive frames. A
       frame stopped at its cap leaves a write to group 12 in flight, the next
       frame reads group 12 from the pool, reads it again, and the old frame's
       write clears the bit, so the second read returns the old frame's APP
       values. Unsquashed speculative writes after a converged frame do the
       same.
     - data corruption
     - Pending-write counter per group. Every circulant in flight is squashed
       on termination, APP writes included, and the counters reset. A frame
       goes to the BCH only after its last write.
     - ``test-decoder`` cases R-01_cap, R-01_budget, R-01_conv and R-01_next;
       ``make formal`` (hazard proof, property ``a_switch_clear``, bounded at
       15 and 18 cycles); ``a_squashed_app_write`` and ``a_squashed_hd_write``
       in the core's checker, in every simulation
   * - R-02
     - Write-back time depended on the layer degree, so a layer of degree 5
       after one of degree 6, or a rate-1/4 frame after a rate-9/10 frame,
       gave two APP writes in one cycle, and an older write could land after
       a newer one at a code switch.
     - data corruption
     - Write-back is a single stream in issue order with read-to-write latency
       ``12 + max(d_prev, d)`` (:doc:`datapath`), which the code builder
       schedules against.
     - ``test-decoder`` case R-02 (normal 1/4, short 9/10, normal 9/10 and
       short 1/4 back to back)
   * - R-03
     - Nothing protected the shared descriptor store. Software could write a
       new code over descriptors that a frame in flight still uses, which then
       decodes a mixed graph and may be reported converged.
     - data corruption
     - Writes to an active bank, a bank with frames in flight, or a descriptor
       inside such a bank's range are refused with SLVERR and counted.
       In-flight counts are readable.
     - ``test-top regs_refuse``, ``refuse_inflight``, ``modes_alternate`` and
       ``modes_alternate_t2``
   * - R-04
     - Strict global output order and a flush that waits made the engine hang:
       one full output ring blocks every stream, the pool fills and flush
       never ends. A satellite frame whose cells stop without a next frame
       start held its slot for ever.
     - hang
     - Per-stream done queues served round-robin, skipping streams with a
       full ring. Per-stream slot quota. Programmable cell-gap timeout.
     - ``test-top out_backpressure`` and ``sat_gap_cut``, ``test-poolout``
       flush case
   * - R-05
     - Modulation tables lived in the code slot, so a transponder cycling
       through its MODCODs needed more than 32 slots and frames were dropped
       as unmapped.
     - requirement missed
     - Thirty-two code slots and 32 separate table sets, each with two banks.
       The MODCOD map and the memory descriptor name one of each.
     - ``test-top modes_pairs``
   * - R-06
     - A core reset in mid-traffic left AXI bursts and responses outstanding,
       whose stale responses then reached the reset engine, and an AXI4-Lite
       write accepted before the reset never got its response.
     - data corruption, hang
     - The core reset also resets both ends of the AXI4 and AXI4-Lite links
       (:doc:`interface`), and a quiesce sequence is given for systems that
       cannot.
     - ``test-top reset_core_access``, ``reset_core_traffic``,
       ``reset_sat_access`` and ``reset_sat_traffic``
   * - R-07
     - Chunks of interleaved lanes made strided parity complete only after four
       times the planned tile, so DVB-S2 QPSK 1/4 and 8PSK 3/5 frames would
       stall or be refused.
     - requirement missed
     - Groups are stored in natural lane order; a parity tile is Q groups by
       24 lanes, sized from QPSK 1/4 and 8PSK 3/5 normal.
     - ``test-inpath`` full-rate runs with parity reordering and
       ``test-top modes_s2_tiles``,
       ``test-top input_rate`` (8PSK 3/5 normal among its frames)
   * - R-08
     - In-order issue stalled every circulant behind a conflicting one.
     - requirement missed
     - An issue window of about four descriptors; the oldest one whose group
       has no write in flight issues.
     - ``test-decoder`` case R-08 and ``test-decoder-hazard``
   * - R-09
     - Hazard stalls, the squash window and code switches share the same 8% of
       cycles, and at QPSK the input, not the decoder, limits throughput, so
       the 92% issue share could not be measured as planned.
     - risk
     - The throughput test uses decoder-bound 1024-QAM or 4096-QAM normal
       frames with ten or more average iterations, counts from first to last
       issue over 40 frames and excludes squashed circulants.
     - ``test-decoder-issue`` (decoder alone) and ``test-top throughput``
       (the ``top_throughput`` case, both builds)
   * - R-10
     - A group touched ``dv`` times an iteration needs about
       ``dv * (P + d + 1)`` cycles. A short rate-9/10 code with degree-4
       groups and check degree 27 needs at least 152 slots for 135 circulants,
       an 11% stall share that no schedule removes.
     - requirement missed
     - The code builder checks the bound for every group and builds within it.
       The team's short 9/10 code (K = 14,760, 41 information groups, four
       layers) uses weight-2 blocks, one layer touched twice and another once.
     - the code builder's bound check (``make model-codes``),
       ``test-decoder-hazard`` and ``test-top hazard_share`` (both builds)
   * - R-11
     - Short DVB codes with few row groups have weight-2 and weight-3 blocks,
       so a group appears more than once in a layer, which the plan refused.
     - requirement missed
     - Adjacent repeats carry the repeat flag, read the same APP value and add
       their change in check message on write-back; the model follows the same
       rule. Standard short profiles still exceed the stall share by the bound.
     - ``test-decoder`` cases R-11 and non_adjacent
   * - R-12
     - The Berlekamp-Massey step holds two dependent GF(2^16) products, about
       3 ns at the slow corner against a 2.22 ns cycle.
     - minor
     - Two cycles a step, or the one-product form.
     - ``make synth-bch``
   * - R-13
     - A budget stop before iteration ``i + 1`` reported a frame as not
       converged although iteration ``i`` had converged.
     - minor
     - The stop reason is converged whenever the last completed iteration
       converged.
     - ``test-decoder`` cases R-13 and R-13_cut
   * - R-14
     - A Chien search over all ``2^m - 1`` positions counts a root in the
       shortened range as a correction.
     - decision
     - Only the ``N_bch`` positions are searched, so such a root makes the
       root count differ from the degree and the frame fails.
     - ``test-bch`` shortened-root and t+1 cases
   * - R-15
     - Speculative hard decisions reached the slot before the convergence
       result: with P = 10 and layers of 7, the speculative iteration writes
       from cycle 24 while the result is known in cycle 26, and squashing the
       circulants still in flight cannot undo two written words, so a
       converged frame's stored word could fail parity.
     - data corruption
     - Hard-decision writes to the slot are delayed by at least the latency of
       the convergence result, and the squash cancels the delayed writes too.
     - ``test-decoder`` case R-15
   * - R-16
     - Four streams of short frames within a quota of six short slots each
       filled all 24 short subslots; stream 0 then kept one short frame in
       every normal slot while its ring stayed full, so no whole normal slot
       could become free and normal frames waited or were dropped.
     - hang
     - The quota counts normal slots occupied (a slot holding any short frame
       of the stream counts once), at most ``SLOTS - 1``, and short frames
       fill partly used slots first.
     - ``test-poolout`` case short_quota and ``test-top modes_subslots``
   * - R-17
     - With A, B, B' (repeat of B) and C in the issue window, a hazard on A
       clearing one cycle after B issued let A slip between B and B', so B'
       added its change to A's write instead of B's.
     - data corruption
     - A group's first occurrence and its repeats issue as one uninterrupted
       run.
     - ``test-decoder`` case R-17
   * - R-18
     - A repeated group without its repeat flag waits on its own layer's write,
       which cannot happen before the layer ends, so the decoder stops for all
       streams. A final descriptor without last-in-layer leaves the last
       layer's writes pending for ever.
     - hang
     - Descriptors are checked before issue (repeat flag against the previous
       group, the final entry ends a layer, the layer degree fits) and a
       violation ends the frame with a table error.
     - ``test-decoder`` cases R-18 and R-18_next
   * - R-19
     - Two column-row 8PSK 3/5 normal frames back to back on one lane, with the
       chunk queue held at the first frame's close: the first frame's held
       band and last bands are still unread when the second frame's streams
       write the same row-store addresses, so the first frame's chunks carry
       the second frame's LLRs.
     - data corruption
     - A frame's parity words wait until the lane's closed frame has sent its
       last parity chunk; the closed frame's end marker waits for its own
       split chunks only.
     - ``test-inpath`` scenario ``colrow_back_to_back`` (pool held at every
       close)
   * - R-20
     - Two pieces of one split chunk reach the boundary store in consecutive
       cycles (16 columns, twists 5 and 0, ``R mod 24 = 18``). If the first
       piece's tag were set only in the update stage, the second would miss
       it, take a second entry, and neither would complete.
     - data loss
     - A new entry is taken in the lookup stage and counts as taken, with its
       tag, for the next lookup; the drain sends one piece a cycle.
     - ``test-inpath`` scenario ``column_row_pieces``, with the checker's
       empty-store assertion at every column-row end marker
   * - R-21
     - With ``Q`` not a multiple of 12 the last block of a band has padding
       columns, which would write groups past the frame.
     - minor
     - Only columns with ``12k + w < Q`` are sent.
     - ``test-inpath`` runs with ``Q`` of 5, 9, 12, 18, 20 and 25 and the
       bench's check that every chunk address is expected
   * - R-22
     - Sequential parity reordering with more LLRs a cell than parity groups
       (short rate 8/9, ``Q = 5``, 12 bits a cell): the beat holding parity
       indices 24 to 35 completes word 0 of lanes 4, 5 and 6, two of them in
       bank 0 in one cycle, and the writer fills a band in 10 cycles that the
       reader needs 12 for.
     - data corruption
     - Such a table set ends with a table error (``BITS <= Q``,
       :doc:`interface`), which the bit deinterleaver checks at the header.
     - ``test-inpath`` and ``sim-inpath`` scenario ``table_refused`` (short
       ``Q = 4`` at 4096-QAM, then a served frame on the lane)
   * - R-23
     - A column-row parity column with a twist (4 columns, rate 3/4, twist 2
       on column 3) writes the end of its last lane first, so word 3 of lane
       359 is written early and overwritten at row 14,041, and its head is
       never completed.
     - data corruption
     - A parity column must start at row 0 (no twist), else the frame ends
       with a table error (:doc:`interface`).
     - ``test-inpath`` and ``sim-inpath`` scenario ``table_refused`` (the
       case above, then the same table set without the twist)
   * - R-24
     - Read as written, the guard that holds a beat writing band ``c + 2``
       until band ``c`` is read also holds the second stream's first word of
       band 4 in an 8PSK 3/5 normal frame, whose held band 2 is read only at
       the close, so the input would stop for good.
     - hang
     - The guard compares bands of the same stream and half of the row store
       only; the held band is kept apart and covered by the rule of R-19.
     - ``test-top modes_s2_tiles``, ``modes_alternate`` and ``input_rate``
       (8PSK 3/5 normal frames with a held band, both builds)
   * - R-25
     - A column-row frame whose parity column starts at row 0 (8PSK 3/5 and
       2/3, 16APSK 2/3 and 3/4, 32APSK 3/4 and 4/5) right behind a frame whose
       last parity bands are still read holds the input about 140 to 150
       cycles, against one cell a cycle.
     - requirement missed
     - Each parity stream has a word queue of 16 words. While the lane's
       previous frame drains, the new frame's completed words wait there and
       land in order once the drain ends; the stream is held only at 12
       queued words.
     - ``test-inpath`` and ``sim-inpath`` scenario ``colrow_back_to_back``
       (seed 38, full pool rate); ``test-top input_rate`` and
       ``input_rate_memory`` (large build; in the small build the slot
       quota holds four of the nine frames of ``input_rate_memory``, see
       :doc:`known_issues`)
   * - R-26
     - An 8PSK normal frame with K = 110 groups ends its first parity stream
       inside a word (the second stream starts at parity group 30), so its
       close flushes a part word from the staging register. When the lane's
       next header follows at once, the frame start clears that register in
       the same cycle and the flush is lost, so lane 51 of the held band
       carries a stale LLR.
     - data corruption
     - The flush goes ahead in the cycle of the clear. Words of the closed
       frame that land after the next frame's start do not count as written
       for the next frame's readers.
     - ``test-inpath`` and ``sim-inpath`` scenario ``colrow_flush_start``,
       which requires the flush to meet a frame start
   * - R-27
     - A 32APSK 4/5 normal frame still drains under a chunk-queue hold when
       the next frame is aborted after its tables or refused, and a third
       frame starts. If draining were tied to the frame just before, the third
       frame's words would land on the first frame's unread band and its
       readers would start while the first frame still owes its last block.
     - data corruption
     - Draining is one state of the lane, set at a close and cleared only when
       the last parity chunk has left and every word has landed; an abort or
       error end never clears it. A drop during a drain discards only the
       dropped frame's deferred words and leaves the closed frame's queued
       words and held band. The aborted frame's close also waits for the
       previous frame's end marker, so the third frame starts only after the
       drain.
     - ``test-inpath`` and ``sim-inpath`` scenario ``colrow_drain_abort``
       (pool ready half the cycles), which requires a close to wait for the
       previous one
   * - R-28
     - The drain ends about 25 cycles after a 32APSK 4/5 normal close, while
       the next frame (8PSK 3/5 normal) is still sending its 64 table words.
       Taking that frame's reader constants at the drain end would take them
       before its tables are complete, and one register for the reader and
       the writer would tag the new words with the draining frame's Q and held
       band.
     - data corruption
     - None needed. The reader constants and reader start are taken at the
       drain end only for a frame whose streams have already taken a parity
       LLR, which follows all of its table words and the column setup;
       otherwise at its first parity LLR. The writers work from the frame's
       own header and column geometry, never from the reader's copy. A table
       refusal is decided at the close, and its drop stops the frame's readers
       and clears a pending start.
     - ``test-inpath`` and ``sim-inpath`` scenarios ``colrow_drain_abort``
       (a refused frame, and drains that end after the next frame's start
       and before its first parity LLR, which the run requires) and
       ``colrow_back_to_back`` seed 38 (readers started at the drain end)
   * - R-29
     - The queue's cover was sized from normal frames only. Short frames whose
       parity column starts at row 0 complete words faster (8PSK 2/3 short,
       ``Q = 15``, two words in 15 LLRs), so 12 words are reached 155 cycles
       after the previous close, and the planned drain bound of 220 cycles
       would hold the input about 65 cycles.
     - requirement missed
     - The cover is stated from the fastest case: 12 words hold at least 90
       LLRs, so a drain of up to about 160 cycles holds no cell. Drains at
       pool rate are shorter; behind a sequential ``Q = 135`` frame and a
       32APSK 3/4 normal frame at most four words were queued, so the queue
       was not enlarged.
     - ``test-inpath`` and ``sim-inpath`` scenario ``colrow_short_behind``
       (short 8PSK 2/3, 16APSK 2/3 and 32APSK 4/5 behind those frames, full
       pool rate, no cell refused)
   * - R-30
     - Enumerating the rotated lattice costs, for 256-QAM, 512 point adds,
       592 compare-selects and a 256-entry metric array, about 15 to 18
       stages and 30,000 pipeline flops in each build.
     - minor
     - Every row and column of the lattice is convex in the other index, so
       its minimum is one evaluation at the odd index found by comparing a
       key against shared thresholds. No metric array is built.
     - ``test-inpath`` rotated scenarios (every size against the model) and
       ``make synth-demap`` at 2,222 ps with the flop count in the README
   * - R-31
     - With an unconstrained basis (15 x 2,048 a term) a difference reaches
       63,488 and a metric needs 42 bits, which sets every adder and
       comparator width.
     - minor
     - The table check refuses a basis whose points leave the signed 12-bit
       range (error code TABLE), so differences fit 13 bits and metrics 33.
     - ``rotated_basis`` (a basis one step outside the range ends with
       TABLE, one just inside decodes) in both builds
   * - R-32
     - The decomposed metric drops ``E = wI I^2 + wQ Q^2``. For I = 100,
       Q = 0 and both weights 1 every decomposed point metric is 10,000
       below the enumerated one, so a point-by-point comparison fails
       although every LLR is right.
     - minor
     - The model compares the raw bit metrics, in which E cancels.
     - ``make model-test`` (random cells, zero weights on either component,
       extreme values)
   * - R-33
     - A satellite frame mapped to a rotated table set with BITS 7 is
       dropped as UNMAPPED at admission (7 divides neither frame length),
       while the plan said every such frame ends with TABLE.
     - decision
     - The admission check on BITS comes first for every class. A rotated
       satellite frame that passes it is admitted, takes its cells and ends
       with TABLE.
     - ``rotated_sat`` in both builds and the ``test-inpath`` table-error
       scenario
   * - R-34
     - The plan's cost of 3,000 to 6,000 added flops left out the rows'
       keys, own terms and thermometer bits, the odd multiples of each key,
       the wider weighting multipliers and the delay stages added to
       classes 0 and 1. Counted from its own stage list it is 10,000 to
       15,000.
     - minor
     - The budget is restated, and the layout of the demapper and of the
       small build is run on the final RTL.
     - ``make synth-demap``, ``make pnr-demap`` and ``make pnr-small``
   * - R-35
     - The held cell was cleared only by a read-error abort. An abort of
       another code after rotated cell j would leave it held, and the next
       rotated frame would start with the stale cell and carry one cell beat
       too many.
     - data corruption
     - Every abort and every header clears the held cell and the saved first
       Q, and the cell input's checker asserts that no cell is held when a
       header passes.
     - ``test-cellin`` rotated cases and ``rotated_count`` and
       ``rotated_reset`` in both builds
   * - R-36
     - A TI block's FEC blocks took the code and table banks active at
       their own admission. A TI block of 20 normal 16-QAM FEC blocks is
       taken on bank 0, software commits 64-QAM tables to bank 1 after 8
       are admitted, and the other 12 are demapped as 64-QAM, 97,200
       LLRs for a 64,800-bit frame.
     - data corruption
     - The TI block records its banks and generator words at the take
       and carries them with every offer, and admission uses them. The
       banks stay in use until its last FEC block is admitted or
       discarded.
     - ``test-tdi`` (every offer carries the banks of its take); *planned*:
       top-level test that commits new tables to the stream's other bank while
       the TI block's FEC blocks are admitted, both builds
   * - R-37
     - Two generator steps a cycle give two valid addresses in most
       cycles, of which the lane takes one, and a P(r) stepped once a
       FEC block with no skip exceeds N_cells for a third of the shifts
       at normal 64-QAM (for example 12,000), so the read lands past the
       block.
     - data corruption
     - The generator looks at its next two candidates, emits the first
       and steps once when it is below N_cells, and otherwise emits the
       second and steps twice. P is stepped until below N_cells.
     - model self-test of every N_d (``make model-test``) and ``make
       test-tdi-addr``, the address generator and the read-out against the
       model for every N_d and DVB-T2 FEC block size
   * - R-38
     - Copying a TI block through the ring reader stopped the memory
       lane. A first TI block of normal 256-QAM with N_FEC = 68 takes
       about 277,000 cycles to copy, while seven memory streams get
       nothing and the issue share falls to about 15%.
     - requirement missed
     - A second cell reader copies TI blocks on the shared system read
       channel by ID, with a limit on outstanding reads, so the memory
       lane keeps carrying memory frames during a copy and during LPDDR
       stalls.
     - *planned*: long TI block copy with the LPDDR write channel held while
       memory streams run at full rate, input rate and issue share measured
   * - R-39
     - Padding makes the largest legal TI blocks bigger than 2^19 + 2^15
       cells. Short 256-QAM with N_FEC = 275 (556,875 cells, N_r = 405,
       B = 4) pads to 561,000 cells and would be refused with TABLE in a
       TI buffer of that size.
     - requirement missed
     - The specification gives the size of the padded matrix and the
       minimum TI buffer, 2,245,632 bytes with the band pitch, which
       takes every legal TI block.
     - model computes the minimum over every legal TI block; ``test-tdi``
       ``min_buffer`` (the minimum taken, one burst smaller refused with
       TABLE); *planned*: the same at the top level
   * - R-40
     - Tiles of 32 and 16 bytes (B = 8 and 4) made partial bursts. At B
       = 4 a FEC block's five tiles in a band are 80 contiguous bytes
       sent as five bursts, 16 bytes of traffic a cell instead of 4,
       each with a masked write.
     - requirement missed
     - A band is one contiguous range with its pitch rounded up to 64
       bytes. Bands are written as consecutive aligned bursts with every
       strobe set, and a FEC block's tiles in a band are read as one
       range widened to 64-byte boundaries.
     - ``test-tdi`` (the LPDDR model's burst checks on every burst, bytes a
       cell equal to the model's at B = 16, 8 and 4 in ``t2_sizes``,
       ``nc_cols1``, ``nc_cols5`` and ``min_buffer``)
   * - R-41
     - L_0 from a maximal register with a loaded seed is no permutation.
       With N_d = 11, 2,025 cells and seed 1, addresses 0 and 1,024
       never come out and two come out twice, for every N_d from 11 to
       15, and seed 0 locks.
     - data corruption
     - The register starts from fixed states (R_0 and R_1 zero, R_2 =
       0...01) and has no seed.
     - model self-test that L_0 is a permutation for every N_d (``make
       model-test``) and ``make test-tdi-addr``
   * - R-42
     - A loaded P(r) register cannot take the standard's form, a
       bit-reversed counter from 0 with skips.
     - data corruption
     - P(r) is that fixed form, restarted with each TI block, with
       candidates of N_cells or more skipped.
     - ``make test-tdi-addr`` (shifts with skipped P candidates) and
       ``test-tdi`` (every FEC block against the model); *planned*: every N_d
       at the top level
   * - R-43
     - Bursts of one tile contradicted the aligned four-beat bursts at B
       = 4 and 8.
     - minor
     - Every access is an INCR burst of four beats, 64-byte aligned,
       with every strobe set.
     - ``test-tdi`` (the LPDDR model's burst checks) and the unit's bound
       checker
   * - R-44
     - A copy read can hold the shared read data channel while the LPDDR
       write side stalls, and a memory frame then stalls inside the
       frame.
     - requirement missed
     - Each cell reader issues a read only with room reserved for all of
       its beats.
     - *planned*: the long-copy test with the LPDDR write channel held
   * - R-45
     - After an error response, the rest of a burst and later
       outstanding beats land in the next fill or copy, on either port.
     - data corruption
     - The beats still due on a port after an error are drained and
       discarded before the next copy or fill.
     - ``test-tdi`` ``ddr_read_error``, ``ddr_write_error`` and ``copy_error``,
       each followed by good TI blocks checked against the model; *planned*:
       the same at the top level
   * - R-46
     - Whether P advances on an error frame was not said. After a
       DDR_READ failure the next FEC block would take the wrong shift.
     - data corruption
     - The counter advances for every FEC block that leaves by any path,
       never for a withdrawn one.
     - ``test-tdi`` ``ddr_read_error`` (the FEC blocks after the failed one
       checked against the model) and the bounded control proof (``make
       formal``)
   * - R-47
     - The lane cannot take a cell every cycle while the satellite lane
       or the chunk queue holds it, and the read-out had no way to wait.
     - data corruption
     - The read-out holds with a skid buffer, and the rate targets are
       stated with the satellite lane idle.
     - ``test-tdi-addr`` (random ready on the read-out) and ``test-tdi``
       (random lane ready); *planned*: mixed satellite and time-interleaved
       streams at the top level
   * - R-48
     - One FEC buffer loses round-robin turns while it fills. Seven TI
       streams and one memory stream with a backlog gave the TI streams
       0.059 cell a cycle.
     - requirement missed
     - Two FEC buffers: one fills while the other is offered or read
       out, and both may hold consecutive FEC blocks of one stream. The
       target is at least 0.8 cell a cycle over 40 FEC blocks.
     - ``test-tdi`` ``lone_rate_normal`` and ``lone_rate_short`` (a lone
       stream); *planned*: TI streams beside a memory stream with a backlog at
       the top level
   * - R-49
     - The number of error frames of a refused TI block was ambiguous,
       for example at N_c = 2,050.
     - minor
     - Every refusal at the take gives N_FEC error frames for N_FEC from
       1 to 1,023 and one otherwise.
     - ``test-tdi`` ``refusals`` (every refusal with its error-frame count);
       *planned*: the same at the top level, indices checked
   * - R-50
     - A taken TI block's hold on its banks did not show in the in-
       flight counts, so software read 0 and still had its shadow write
       refused.
     - minor
     - The TI block counts in its banks' in-flight counts from the take
       until its last FEC block leaves.
     - ``test-tdi`` (take and release events of every TI block); *planned*:
       shadow writes to a queued TI block's banks, counts read back
   * - R-51
     - When a TI ring entry is released was not given.
     - minor
     - When the copy's last read has returned.
     - *planned*: the long-copy test
   * - R-52
     - A 64-byte aligned region split in two can leave the second TI
       buffer 32 bytes off alignment.
     - minor
     - The region's base and size are in 128-byte units.
     - ``test-tdi`` (the LPDDR model's alignment check, TI buffers of both
       entries); *planned*: regions of several sizes at the top level
   * - R-53
     - P(r) found at the start of a fill, from a counter that advances
       only when a FEC block leaves, is stale with two buffers. At
       normal 64-QAM (P = 0, 8,192, 4,096, 2,048) block 1 fills with
       8,192 and waits, block 2 fills before block 1 leaves and also
       takes 8,192, and every later block takes its predecessor's shift.
     - data corruption
     - P(r) is found at admission, stepping at most twice from the
       stream's counter.
     - ``test-tdi`` ``lone_rate_normal`` and ``mixed`` against the model, and
       the bounded control proof at two streams (``make formal``)
   * - R-54
     - Copy reads reserved in a buffer of two bands shrink with the
       band. COLS = 1 and N_FEC = 1 at normal 256-QAM give 16-cell
       bands, at most 32 cells outstanding, and 0.32 cell a cycle at a
       read latency of 100 cycles.
     - requirement missed
     - The corner-turn buffer is a ring of whole bands over 16,384
       cells, and a reservation takes room anywhere in it.
     - ``test-tdi`` ``cols1_stream`` (0.999 cell a cycle); *planned*: the same
       at the top level
   * - R-55
     - A withdrawal drops the other buffer's fill while its reads are
       outstanding. With 80 beats still due on the in-order read ID, the
       next fill counts them as its own.
     - data corruption
     - The beats still due for a dropped fill are counted and discarded
       before any beat of the next fill is written.
     - ``test-tdi`` ``withdraw_fills`` and ``withdraw_holds``
