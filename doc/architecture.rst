Architecture
============

Megrez-FEC decodes DVB-S2, DVB-T2 and DVB-C2 frames for up to eight streams
with one layered min-sum LDPC core. Cells enter through two lanes, one for the
satellite demodulator and one for frames that software leaves in memory. They
are demapped to 6-bit LLRs, deinterleaved into quasi-cyclic order and written
into a pool of frame slots. The decoder takes ready frames in order, the BCH
decoder corrects what the LDPC decoder left, and the output unit writes each
baseband frame with its status word into the stream's output ring. The
partition follows "Integrated DVB-X2 Receiver Architecture with Common
Acceleration Engine", section 3.4: time and cell deinterleaving stay in the
frame processor's software, and the satellite demodulator feeds the engine
through its own FIFO in its own clock. The decoder structure follows section
3.3 of the same paper.

.. code-block:: text

    satellite port ──► cellin: async FIFO, 4,096 cells ─┐ priority
    AXI4 read      ──► cellin: descriptor rings, cells ──┘
                              │ one cell a cycle, tagged by lane
                              ▼
                       demap ─► bitdi ─► pool (LLR store, slot states)
                                           │ first touch  ▲ hard decisions
                                           ▼              │
                                 seq ─► ldpc: APP memory, shifters, PEs
                                           │
                                 bch: syndromes, Berlekamp-Massey, Chien
                                           │ corrected on the second read
                                           ▼
                                 out: per-stream selection ─► AXI4 write

Units
-----

=========  =====================================================================
unit       function
=========  =====================================================================
regs       AXI4-Lite slave, code slots and table sets with shadow banks,
           descriptor store, stream contexts, statistics, interrupts, readback
cellin     memory lane (descriptor rings, cell reads, round-robin per frame)
           and satellite lane (clock crossing, 4,096-cell FIFO, frame assembly,
           drops)
demap      one cell a cycle to 2 to 12 LLRs, weighted and saturated to 6 bits
bitdi      codeword positions, parity reordering, chunk assembly into the pool
pool       frame slots, LLR and hard-decision stores, decode, BCH and done
           queues, quotas
seq        descriptor streaming, issue, first touch, hazard counters,
           termination
ldpc       APP memory, shuffle and reshuffle rotators, processing elements,
           check-message RAM, write-back
bch        syndromes, Berlekamp-Massey, Chien search, correction
out        output ring selection, record packing, AXI4 write bursts
=========  =====================================================================

Every unit is parameterized. The large build has 360 processing elements,
eight streams, six normal slots and a Chien search of 90 positions a cycle.
The small build has 90 processing elements, two streams, three slots and 30
Chien positions, and issues a circulant as four quarter-circulants.

Frame flow
----------

A frame is admitted when its first cell is at hand: its lane asks the pool
for a slot of the frame's size, and the banks of its code slot and table set
that are active at that moment stay with the frame. The lane then sends a
header beat, the 64 words of the table set and the cells down one stream to the
demapper. Both lanes share the demapper and the bit deinterleaver, which keep
one frame in assembly for each lane.

The bit deinterleaver turns each LLR into a column group and a lane and
assembles chunks of 24 consecutive lanes of one group. Chunks are written
whole into the slot's banks (`Bit deinterleaver`_). First-touch reads of the
decoder always win over chunk writes to the same slot.

The four short frames of a normal slot share its banks, so the first touches
of a short frame being decoded hold back the chunks of a short frame filling
another quarter of the same slot. A first-touch run (the four quarters of a
circulant in the small build, and a group repeated within a layer) therefore
reads the pool once, in its first cycle, and the later cycles of the run take
the group from the pool's read register, which a readback does not load
until the run has ended. A short frame then costs at most one pool cycle per
column group, 45 in all, and in the small build at most one cycle in four.
If every quarter read the pool again, the first layers of a short frame would
hold the chunk queue for up to 180 cycles in a row, long enough for the
demapper to refuse cells of both lanes.

The sequencer issues one circulant a cycle. A column group's first touch in a
frame reads the pool, later ones read the APP memory. Each group has a counter
of writes in flight, and a circulant waits only if its own group has one. The
check-message RAM holds min1, min2, the index of min1 and the total sign for
each row and the sign of each edge. Each processing element has two MIN_GEN
units beside its CNU (``mgz_ldpc_min_gen``). The first rebuilds the previous
iteration's message from the check-message RAM before the CNU, and the second
builds the layer's new message at write-back. Write-back is one stream in issue
order with a fixed read-to-write latency, so a short layer after a long one
waits.

The sequencer fetches a frame's descriptors pass by pass into a window of
eight entries and issues from its first four. A group's run (its first
occurrence and its repeats) starts only when all of it is in the window,
which is known from the descriptor behind it, from LAST_IN_LAYER on its tail,
or, once the layer's LAST_IN_LAYER circulant has issued ahead of older
entries, for every run left in the layer, because nothing of the layer can
follow. A frame's stop at its cap or
budget is decided in the cycle after the last circulant of an iteration
issues, whatever the state of the next iteration's circulants, so the frame
behind it starts without waiting on their groups. In a pass that is known to
be the last (the pass at the cap, or a bypass pass) the fetch goes on into the
list of the frame waiting in the decode queue instead of starting over, so
that frame starts after two idle cycles with a full window. Its
table errors are held until it is taken. Descriptors are read two cycles
after their address and registered once more before the table checks.

The BCH unit reads a decoded slot's hard decisions for the syndromes, finds
the error locator and searches the shortened positions. Its error list is kept
until the output unit selects the frame, when the hard decisions are read a
second time and corrected on the way out, through a four-word instance of
the common FIFO (``mgz_fifo``). A slot is freed after the last write response
of its record.

Cell input
----------

Each lane of the cell input ends in an output stage (``mgz_cellin_lane_out``)
with a queue of four beats towards the demapper. The stage reads the frame's
64 table words from the register block up to eight words ahead of the header,
so that they follow the header without a gap, and takes the lane's header,
cell and abort beats around them. Every cell beat leaves with a second weight
for Q (``csi_q``), which is a copy of ``csi`` except in rotated frames.

The satellite lane goes first at the demapper port, but a beat once offered
stays until it is taken. A header is offered only once its first two table
words stand behind it in the stage's queue, wait in the read-ahead buffer
or land there in that cycle, so that they can follow it without a gap, and
the port then sends the three back to back. The length of this run is one
constant, ``HEADER_RUN`` of ``mgz_cellin_pkg``, which the output stage and the
port's run counter both use. The bit deinterleaver holds a header while the
column-row frame before it on the same lane leaves the column delay line,
and meanwhile takes one more beat and refuses the next. Those two beats are
therefore table words of the same frame and never a cell of the other lane.

Demapper port
~~~~~~~~~~~~~

The demapper has no ready output. It gives two flags, each driven by a flop,
and a beat is taken in a cycle in which the flag of its kind is set: a header
or table beat on the gap flag, a cell or abort beat on the cell flag. The
cell input picks the flag for the head of each lane and pops that lane by
the same rule that the demapper accepts by, so no path runs from the offered
beat back into the cell input. A beat that is not taken stays offered
unchanged. The flags follow the demapper's credit count as given in
`Cells refused inside a frame`_.

==========================  ==========  =========================================
signal                      direction   meaning
==========================  ==========  =========================================
``cellin_demap_valid``      to demap    a beat is offered
``cellin_demap_beat``       to demap    lane, kind, last flag and payload
``demap_cellin_cell_room``  to cellin   a cell or abort beat is taken when offered
``demap_cellin_gap_room``   to cellin   a header or table beat is taken when
                                        offered
==========================  ==========  =========================================

Rotated frames
~~~~~~~~~~~~~~

The memory lane's output stage undoes the Q delay of a CLASS 2 frame
(:doc:`datapath`). It reads the class from table word 0 as that word goes to
the queue. In a rotated frame it keeps each received cell in a hold register
until the next cell arrives, and then sends the held cell's I and weight with
the new cell's Q and weight. The first cell's Q and weight are also saved.
When the cell with the last flag arrives, the held cell is sent paired with
it and the last cell takes its place. In the next cycle the last cell leaves
with the saved Q and weight and the last flag, while the lane is held off.
A rotated frame therefore still takes one beat a cell, one cycle later than
an unrotated one, and the next header follows its last cell at once.

A header, an abort with any error code and the core reset clear the hold
register, the saved Q and the class. Only their valid flags have a reset, the
held data has none. A frame that ends with CELL_COUNT or CODE_INVALID at
admission has no cells and holds nothing. The satellite lane's output stage
does not pair. A satellite frame with a CLASS 2 table set passes with its cells
unpaired and is ended with TABLE by the bit deinterleaver, which serves the
class for memory frames only.

Demapper
--------

The demapper (``mgz_demap``) takes one beat of either lane every cycle into a
pipeline of 19 stages that never stalls. Header, table and abort beats pass
unchanged, and a cell beat leaves with its 2 to 12 LLRs. Every beat takes the
same 19 cycles whatever its class, so the beats of both lanes leave in the
order in which they came. Each lane has its own table registers, which the
table beats load at the input stage. A cell takes its lane's values there and
carries what later stages need, so a later frame's table words never change a
cell in flight.

=======  ========================================  ==============================================
stage    classes 0 and 1                           class 2 (``mgz_demap_rotated``)
=======  ========================================  ==============================================
0        input register and lane tables            input register and lane tables
1        differences to the points, axis values    weights times the lane products, ``wI*I``,
                                                   ``wQ*Q``
2        squared distances                         P, R and X / 2; ``wI*I`` and ``wQ*Q`` times
                                                   the basis
3        minimum trees (class 0) and axis          F and G (lower half), multiples of X / 2,
         metrics (class 1), one level a stage      P and R
         from stage 3 to stage 7
4                                                  keys (lower half), F and G (upper half)
5                                                  keys (upper half), multiples of F and G,
                                                   threshold comparisons (lower bits)
6                                                  threshold comparisons (upper bits), counts,
                                                   base (lower half)
7                                                  base (upper half), metric (lower half)
8        raw metrics                               metric (upper half)
9, 10    delay                                     label-bit minima
11-13    raw metric less zero, magnitude and sign  difference of the minima, magnitude and sign
14-16    magnitude times weight                    magnitude times weight
17, 18   rounding and saturation, LLRs             rounding and saturation, LLRs
=======  ========================================  ==============================================

The weight of stage 14 is formed early and delayed. It is the cell's
channel-state weight times the lane's noise scale over 256, rounded down
(the noise scale alone for class 2), taken as two partial products in stage 2
and their sum in stage 3.

Rotated square QAM
~~~~~~~~~~~~~~~~~~

Class 2 takes the minima of :doc:`datapath` over the rows and columns of the
lattice instead of its points. Less a term that every point shares, the
metric of point ``(a, e)`` is ``a*a*P + e*e*R + a*e*X - 2a*F - 2e*G``, with
the coefficients below. Along row ``a`` it is ``e*e*R + e*K(a)`` plus a term
in ``a`` alone, with the key ``K(a) = a*X - 2G``. Because ``R`` is never
negative, the row is convex in ``e``: going from ``e`` to ``e + 2`` lowers it
exactly when ``K(a) < -4j*R`` with ``e = 2j - 1``. The comparisons with these
thresholds form a thermometer whose count ``c`` gives the best level
``e = 2c - 15``, and the row minimum is the row's metric at that level. A tie
gives the same minimum either way. Columns work the same way with ``P``,
``L(e) = e*X - 2F`` and the thresholds ``-4j*P``.

There are 16 row slots and 16 column slots, at the levels ``2r - 15`` of
256-QAM. A smaller size uses the middle ``2**h`` slots of each, forces the
comparisons of steps outside its levels (true below them, false above them) so
that the best level stays inside, and gives its unused slots the largest
metric. Each slot compares its key with 14 thresholds and takes the middle
step from its sign, 448 comparators a cell. The thresholds are ``R``, ``3R``,
``5R`` and ``7R`` shifted, and a comparison with a negative threshold
``-4j*R`` is made as ``~K >= 4j*R``. Each comparison is split like the key.
Its lower 18 bits (the key's lower half and its zero bit) are compared in
stage 5 with the other side's multiples of that stage, and its upper bits in
stage 6, where the lower result counts only when they are equal. ``e*e*R``
is picked one-hot from the odd square multiples of ``R``, and ``2c*K`` is
added from the bits of ``c``.

The rows and the columns are two instances of one module
(``mgz_demap_rotated_side``), side 0 for the rows and side 1 for the columns.
From stage 3 to stage 8 a side forms its own keys, thresholds, counts and slot
metrics. It takes three values from the other side: the linear coefficient
for its keys (``G`` for the rows), the quadratic coefficient times 1, 3, 5 and
7 for its thresholds (``R`` to ``7R``, from stages 4 and 5), and that
coefficient's odd square multiples for ``e*e*R``. The multiples of ``X / 2``,
which both sides read, are formed once, in ``mgz_demap_rotated``.

The eight label-bit minima of a side come from one tree of compare-selects
(``mgz_demap_minima``). For 256-QAM, label bits 0 to 2 never split two
neighbouring slots, and bit 3 groups slots ``4m`` and ``4m + 3`` for value 1
and ``4m + 1`` and ``4m + 2`` for value 0. Pair minima, quad minima, the pairs
``(0, 3)`` and ``(1, 2)`` of pairs, and the bit-3 groups give all eight with 36
compare-selects a side. For ``h < 4`` bits per axis, label bit ``n`` is bit
``n + 4 - h`` of the 256-QAM label on the used slots, and bit 1 is its
inverse, so the same minima serve every size. Cell bit ``2n`` comes from the
rows and ``2n + 1`` from the columns, and bits from ``2h`` on are zero.

Synthesis builds a sum of two words as one ripple adder whenever its timing
estimate allows it, and a ripple adder of 33 bits misses the clock before
layout repair. Class 2 therefore keeps its sums of two wide words short:

* products wider than 24 bits are formed from 5-bit or 6-bit pieces of one
  factor and summed in the next stage,
* the odd multiples of ``X / 2``, ``P``, ``R``, ``F`` and ``G`` are kept as a
  sum and a carry word, which the sums that read them take as two operands,
* F, G, the keys, the base and the metric add their lower 17 bits a stage
  ahead of their upper bits, which take the carries of the lower half.

Words 4 and 5 of a lane load its basis at the input stage, and its products
``U1*U1``, ``U2*U2`` and ``U1*U2`` (and those of ``V``) are formed over the
next two cycles. A lane's cells follow those words by more than 50 beats.

Weighting and output queue
~~~~~~~~~~~~~~~~~~~~~~~~~~

Each output bit has its own scaling pipeline (``mgz_demap_scale``). It takes
the two label-bit minima of class 2, or the raw metric and zero of the other
classes, forms both differences, each over two stages, and keeps the one that
is not negative as the magnitude. The magnitude is multiplied by the weight in
2-bit digits of the weight, summed for each half of the magnitude and then
whole, and rounded and saturated as :doc:`datapath` states. The weight is
``(w * ns) >> 8`` with ``w = csi``, or ``w = 256`` for class 2, whose
channel-state weights are inside its metric. Each bit keeps its own copy of
the weight, loaded only while the bit is used.

The output queue is an instance of the common FIFO (``mgz_fifo``) and holds
36 beats, the 19 of the pipeline and 17 more, in flops. A cell is taken while
fewer than 36 beats are in the pipeline and the queue together, so the
pipeline always finds room, and a refused header or table beat at the bit
deinterleaver holds the input after the 17 beats beyond those in flight. The
queue's pointers wrap at 36.

A header or table beat is taken only while at most 20 beats are in the
pipeline and the queue, as many as a steady flow of one beat a cycle keeps
there. With both lanes busy the input takes a beat every cycle, so every
cycle in which the bit deinterleaver stalls leaves one more beat in the
queue, and only a cycle without a beat takes it out again. Without the rule
the stalls behind column-row headers and at first-touch reads add up over
many frames until the 17 spare entries are full, and cells are then refused
in the middle of frames. With it the backlog is given back between frames,
by refusing header and table beats, which delays no cell of a frame.

Bit deinterleaver
-----------------

Each input lane has its own frame in assembly, with its own tables and write
state, and a beat of either lane can enter every cycle. The codeword index of
every LLR follows :doc:`datapath`. The pool takes a frame as chunks of 24
consecutive lanes of one column group, each written as a whole word, so the
bit deinterleaver gathers LLRs into chunks before they reach the chunk queue.
Every RAM below sits behind the one-read one-write wrapper and is written only
in whole words, so no write mask is needed anywhere.

Information bits, and every bit of a frame without parity reordering, arrive
in codeword order in sequential mode. Two chunk registers for each lane take
the 2 to 12 LLRs of a beat, and a chunk goes to the queue when its last lane
is filled. In column-row mode every column writes a run of consecutive
positions, one LLR a row. Each column has a gather register and a slot that
holds its completed chunk until the drain takes it, because up to 24 columns
can complete a chunk on the same row.
These stay in flops. A row takes one cycle with up to 12 columns and two
cycles with up to 24, and a column completes a chunk every 24 rows, so whole
chunks need at most half of the drain's cycles. The drain takes one piece a
cycle and stops only while the chunk queue has no room, which stops the input
too. A slot is therefore empty again before its column's next chunk, so the
input has no slot stall, and the bound checker asserts that no chunk or
run-end piece ever completes over a full slot. A step held by a stall writes
its gather register and slot again in every cycle of the hold, with the same
values, so only the column's position waits for the stall to end. A chunk
that a run boundary splits (column start, twist wrap or column end) is merged
in the boundary store described below.

The chunk queue holds 64 chunks in a RAM and counts as full at 60, which
leaves room for the chunks already on their way. From 48 chunks on it asks
the sequencer to hold first touches (`Cells refused inside a frame`_).

The queue takes one chunk a cycle, in this order: a natural chunk, a frame's
end marker, a split column-row chunk, a parity chunk. A parity drain whose
lane has already started its next frame goes ahead of the other lane's
parity, because that frame's parity waits for the drain. Otherwise the two
lanes' parity chunks alternate.

Parity reordering
~~~~~~~~~~~~~~~~~

With parity reordering, parity index ``j = i - K`` goes to group ``j mod Q``
and lane ``j div Q``. Parity therefore arrives lane by lane, with all ``Q``
groups of lane ``n`` in a row, while a chunk is 24 consecutive lanes of one
group. The parity row store turns this around in RAM.

A row-store word holds 12 LLRs (72 bits) of one parity lane: word ``k`` of
lane ``n`` holds groups ``12k`` to ``12k + 11``. Each lane takes
``ceil(Q / 12)`` words (at most 12), and the unused groups of its last word are
padding. A band is the 24 lanes of one chunk (band ``c`` holds lanes ``24c``
to ``24c + 23``), so a frame has 15 bands.

A stream writer keeps the word being filled in a staging register and places
the LLRs of each beat at their group offsets. A word is written when it is
full or when its lane ends. At most two words are completed by one beat: word
``k`` and the short last word ``k + 1`` of the same lane. The rest of the beat
starts word 0 of the next lane and cannot complete it, because a beat has at
most 12 LLRs and at most ``Q`` of them.

In sequential mode each lane's writer takes its write enable from a register
of its own, decoded from the beat's lane in the stage before. The enable
reaches every bit of the staging and completed words, and a valid bit shared
by both lanes, with a lane compare behind it, was too slow at that fan-out.

The placement of a beat in the words is worked out a stage ahead of the
writer: the word index and offset of its first group, how many of its LLRs
the lane still takes, whether the lane ends, and the offset at which the
filled part ends. In sequential mode the plan stage computes it from the
lane's position and registers it with the beat, and a column-row stream
computes it as its write is registered. Only the shift of the beat's LLRs
into place is then left between those registers and the staging and
completed words. The parity group count that both use is the one computed
from the header, so no subtract sits ahead of them either.

Each stream has two banks, and word ``k`` of lane ``n`` lies in bank
``(n + k) mod 2`` at address ``s * 144 + (n mod 24) * 6 + floor(k / 2)`` for
band slot ``s``. Two words that complete together are consecutive words of
one lane, so they always go to different banks, and every write is one whole
word of one bank. A band uses slot ``c mod 2``, so the writer fills band
``c + 1`` while band ``c`` is read.

Bands are read block by block. Block ``k`` of a band is word ``k`` of its 24
lanes, read two lanes a cycle (lanes ``2m`` and ``2m + 1`` are always in
different banks) into one half of a double-buffered transposer of 24 by 12
LLRs. Chunk ``(c, 12k + w)`` is column ``w`` of the block, and the full half
sends one chunk a cycle to the chunk queue while the other half fills. Only
the columns with ``12k + w < Q`` are sent, so the padding of a lane's last
word never reaches the pool. A block
is read only after the writer has written word ``k`` of the band's last lane,
counted from the cycle after the RAM write, so a read never meets the write of
its own word.

A beat that would write band ``c + 2`` before the reader has read the last
block of band ``c`` is held at the input. The reader needs ``12 * ceil(Q /
12)`` cycles for a band, which the writer fills in ``24 * Q / b`` cycles, at
most 0.92 of that time (``b = 12``, ``Q = 13``), so this guard holds the input
only while the pool holds the chunk queue.

A frame's close does not wait for its parity to be read. From its close
until the transposer has sent its last parity chunk and all of its words have
landed, the lane's parity path drains the frame. At the close at most the last
band of each stream and the held band are unread, about 85 to 120 cycles at
pool rate for a column-row frame. The frame's end marker waits for the drain and for the frame's own
split chunks, which the column-row unit tells apart by their subslot.

Meanwhile the lane's next frame can start, and its words must not land in a
band slot that is still to be read. Each parity stream therefore has a word
queue of 16 entries between its staging register and its banks, each entry a
72-bit word with its lane, band, word index and held flag. Draining is one
state of the lane, set at a close and cleared only when the drain ends. A word
of a frame that started while the lane drains is deferred: it is pushed into
the queue, and so is every later word while the queue holds one, so words land
in order. Deferred words always form the tail of the queue. They wait until the
drain ends, while any words of the draining frame ahead of them keep landing,
one a cycle. The new frame takes its frame constants and starts its readers at
the drain end if its streams have already taken a parity LLR, which comes after
all of its table words and the column setup, and otherwise at its first parity
LLR. Its readers count only the words that have landed, and the draining
frame's last words do not count for them. The close of a frame whose first
stream ends inside a word flushes that word from the staging register, and the
flush goes ahead even when the next frame's start clears the register in the
same cycle.

Only column-row streams use the queue. A stream completes at most one word a
cycle, and 12 queued words hold at least 90 LLRs of one stream (two words in
15 LLRs at ``Q = 15``, short 8PSK and 16APSK 2/3) and 135 to 144 for the
normal frames whose parity column starts at row 0 (8PSK 3/5 and 2/3, 16APSK
2/3 and 3/4, 32APSK 3/4 and 4/5). A column-row frame's first parity LLR comes
at least 70 cycles after the previous frame's close (the header, 64 table words
and the column delay line), so a drain of up to about 160 cycles after the
close holds no cell. At pool rate the drains are shorter. A 32APSK 3/4 normal
frame, whose first stream's last band, second stream's last band and held band
are all left at its close, drains in about 120 cycles, and behind it and
behind a sequential frame with ``Q = 135`` the unit bench never queued more
than four words (scenario ``colrow_short_behind``). A stream is held while its
queue holds 12 or more words. The hold is decided a cycle ahead from the queue
count, and the four spare entries take the LLRs already in flight, so the
queue never holds more than 15 words. A sequential-mode frame's parity beat is held at the input
while the previous frame drains, which `Cells refused inside a frame`_
bounds.

A lane's next close waits until the previous frame's end marker has left,
and that marker waits for the drain. An abort beat that finds the lane's
closer waiting goes to a spare closer of the lane instead and takes its
place when the waiting marker leaves, so an aborted frame does not hold the
input. By then the lane's next frame may have started, so the moved entry
sends no close pulse to the parity unit and waits only for the aborted
frame's split chunks. The aborted frame's last natural chunk is pushed two
cycles after its abort beat, and the move comes no earlier. Any other close,
and an abort that finds the spare closer taken, waits at the input.

In column-row mode at most two columns hold parity, and each of them is a
stream of one parity index a row. The column that holds position ``K`` uses
the writer and banks of sequential mode. The next column starts at parity
index ``j1`` (lane ``n1``, group ``g1``) and has its own writer, banks and
slots. The band that holds ``j1`` is the held band. The second stream writes
its lanes after ``n1`` at the start of the frame, the first stream its lanes
before ``n1`` at the end, and each writes them to the upper half of its own
per-lane addresses (``s * 144 + (n mod 24) * 6 + 3 + floor(k / 2)``, since
``Q <= 72`` needs at most three addresses a lane and bank). The word of lane
``n1`` that holds ``g1`` has LLRs from both streams. The second stream keeps its
part in a one-word register, and at the frame's close it is merged into the
first stream's last staging word, which is then written whole. The held band
is read after the close, and the reader takes each of its words from the
stream that wrote it.

Boundary store
~~~~~~~~~~~~~~

The boundary store holds the pieces of split column-row chunks, 48 entries a
lane. The tags (subslot, group, chunk and lane mask) stay in flops, and the
144-bit data of each entry lies in a RAM indexed by entry. A piece passes
three stages. The match stage compares it with every tag and registers the
one-hot result, the lookup stage picks the matched entry or a free one and
issues the read of its data, and the update stage merges the piece into the
data read and writes the whole entry back, or sends the chunk to the output
buffer when it is complete. An entry that the update allocates counts as
matched and taken in the same cycle, so a later piece of the same chunk,
still in the match or lookup stage, is sent to it. No piece frees an entry
while another piece of its chunk is in flight, so a match holds for the
next cycle.

Free entries are searched a cycle ahead from registers, among the entries
that no valid bit holds and that the update does not write. An entry freed
by a completed chunk is therefore reused a cycle later, and where the update
allocates the lowest free entry the lookup takes the second lowest. The
update writes the tags and the RAM word of a completed chunk as well, which
is harmless because the entry's valid bit clears and its next owner never
reads that word, and keeps the chunk-full check off the write enables.

This is a read-modify-write with one cycle between read and write. When the
lookup reads the entry that the update writes in the same cycle, the update
takes the merged word it wrote from its own register, and the RAM's read
data, which is undefined then, is not used. No other hazard exists, because
an entry is written back in the cycle its update moves on. The RAM holds its
read data while the update waits for the output buffer.

The lookup waits only while the update stage waits for room in the two-chunk
output buffer. It has no wait for a full store: a piece that needs an entry
always finds a free one among the 48, and the bound checker asserts it.

Resets, aborts and errors
~~~~~~~~~~~~~~~~~~~~~~~~~

A frame's abort or error end clears its writers, readers, queued words and
boundary tags. An abort of a frame that started while the previous frame of
the lane drains discards only its own deferred words and leaves that drain,
its queued words and its held band alone.
The RAM contents are left as they are: a word is read only after it has been
written in the same frame. A table set that needs more than the row store
holds (``Q > 135`` in sequential mode, ``Q > 72`` or more than two parity
columns in column-row mode) ends with the table error of :doc:`interface`.

Cells refused inside a frame
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The demapper takes a header or table beat only while at most 20 beats are in
its pipeline and queue, and a cell while fewer than 36 are. These are the gap and cell
flags of its input port, registered from the next cycle's count. With a beat
arriving every cycle, each cycle in which the bit deinterleaver stalls its
input leaves one more beat there, so from the last header or table beat
taken, 15 stall cycles refuse the next cell of either lane. The stall is
common to both lanes. The limits below are those of the specification: both
lanes together bring at most one beat a cycle of at most 12 LLRs, so at most
0.5 chunks a cycle enter from the input, and a strided frame has ``Q <= 135``
and at least 3,240 information bits (the short rate-1/4 code), which at 12
bits a cell are 270 beats.

Three stalls inside a frame are left, and each is bounded here.

=========================  ==================================================
stall                      bound
=========================  ==================================================
chunk queue at 60          never, the queue stays at or below 52
strided parity guard       no cycle within a frame, no hold for one strided
                           lane behind a drain beside the other lane's
                           drain, or beside its strided read of a band of
                           ``Q <= 65``; a larger band beside a slow lane and
                           the case of both lanes are open
                           (:doc:`known_issues`)
close of an aborted frame  none for one abort behind a drain, a second abort
                           while the first waits is open
=========================  ==================================================

Chunk queue
    The pool writes a chunk every cycle except while a first touch reads the
    slot of the chunk at the queue head, and it loses one more cycle after
    such a run while it refills its own two-entry register. A short frame
    reads the pool once for each of its 45 column groups. Without a limit on
    first touches, the growth of the queue over a window that starts empty
    is at most the blocked cycles less the cycles in which the pool writes,
    plus the chunks that the unit held back at the window start. A complete
    one-pass short frame of ``E`` circulants, issued one a cycle with two
    idle cycles to the next frame, adds at most ``45 - (E + 2) / 2`` chunks,
    and a part of a pass at either end of the window at most 22.5. The team
    codes have ``E`` from 126 to 198 and any DVB short code at least
    ``3 * 9 + 2 * 36 - 1 = 98``, so with natural chunks alone the queue
    holds at most 48. A parity drain, however, can push a chunk every cycle
    for over 100 cycles (a band of up to 135 chunks), and a column-row row
    can complete 24 chunks at once. While chunks come every cycle, every
    blocked cycle adds one, and the 135 first touches of three short frames
    of the normal slot that a lane fills could take the queue past 60.

    The unit therefore raises ``bitdi_seq_ft_hold`` in the cycle after its
    queue holds 48 chunks or more, the sequencer registers it, and while the
    registered hold is set no new run is picked while any group in the
    issue window is still untouched in the frame (a run already started goes
    on). Testing the whole window rather than the picked entry keeps the
    scan's choice off the issue path. The last first-touch run picked
    before the hold reads the pool two cycles after the queue reached 48, so
    at most three blocked cycles and the refill cycle follow that point, and
    the queue holds at most 52 chunks. From then on the pool writes a chunk
    every cycle and at most one enters, so the input is never stopped for
    room. The top-level checker (``a_queue_bound`` in ``mgz_top_chk``)
    asserts the bound of 52 in every top-level simulation. In the
    small build a run reads the pool at most once in four cycles, so without
    drains the queue shrinks there, and the hold covers drains in the same
    way.

Strided parity guard
    Within a frame the reader of band ``c`` must finish before the writer
    starts band ``c + 2``. The writer takes at least ``24 * Q / 12 = 2Q``
    cycles a band. In that time the other sources push at most one chunk for
    every 24 of their LLRs, together with the writer's own lane at most
    half the cycles, so the reader's ``Q`` chunks always find push slots,
    and it needs ``12 * ceil(Q / 12)`` cycles of reads, at most 0.92 of the
    writer's time (``Q = 13``). The guard therefore holds only while the
    chunk queue has no room, which the first-touch hold prevents in the
    whole design. The unit bench reaches it with a pool that refuses chunks
    at random (scenario ``parity_guard``).

    A strided frame's first parity beat waits while the lane's previous
    frame drains. At its close that frame's last band, up to 135 chunks and
    12 blocks, is unread, because block ``k`` is read only after the band's
    last lane has written word ``k``. The next frame's first parity beat
    follows at least 335 beats of its lane (header, 64 table words and 270
    information beats). Once that frame has started, the lane's drain goes
    ahead of the other lane's drain. It takes turns with the other lane's
    strided reads inside a frame, because those have the deadline above.

    Beside the other lane's drain, or with no parity on that lane, the drain
    finds at least 65 + 135 push slots in the 335 cycles (the lane brings no
    chunk during its header and table words and one chunk every two cycles
    after them), against 135 chunks and 144 cycles of reads. The bound holds
    at a lower lane rate as well, since the deadline grows as fast as the
    slots.

    Beside a strided read of the other lane, let that lane bring ``b`` beats
    before the deadline, so the window is at least ``335 + b`` cycles. The
    drain's lane takes at most 135 of its slots with natural chunks, and
    the other lane at most its reader's backlog ``R`` at the drain's start
    plus ``b / 2`` chunks of either kind. The drain therefore gets at least
    ``200 + b / 2 - R`` slots. A reader that keeps pace has at most one band
    left, so ``R <= Q`` of the other lane, and the drain's 135 chunks fit
    whenever ``Q <= 65 + b / 2``. The turns alone give the drain at least
    half of the ``200`` slots left without the other lane's beats, so in the
    worst case (``Q = 135``, ``b = 0``) 35 chunks are left at the deadline,
    and the next frame's first parity beat waits up to about 70 cycles for
    them.

    The other lane's reader, in turn, gets at least every other push slot
    that the drain also wants. Over the ``2Q + a`` cycles in which its
    writer fills a band (``a`` beats of the drain's lane) the drain's lane
    takes at most ``a / 2`` slots with natural and split chunks, so the
    reader finds at least ``Q + a / 4`` slots, against ``Q`` chunks and
    ``12 * ceil(Q / 12)`` cycles of reads. With the drain's lane idle
    (``a = 0``) and a drain chunk ready in every cycle this bound has no
    margin. The drain readies at most 135 chunks in 144 cycles, and the
    unit bench scenario ``drain_beside_strided`` (a drain of ``Q = 135``
    beside a strided read of ``Q = 13`` at full lane rate) runs without a
    hazard stall (``make test-inpath``).

    If both lanes close such a band together and both have started their
    next frames, the two drains alternate and 270 chunks compete for about
    265 slots before the earlier frame's parity, which this argument does
    not close.

Close of an aborted frame
    A frame aborted after its table words closes 65 beats after its header,
    while the frame before it may still drain. The abort goes to the lane's
    spare closer and the input goes on. A second close of the lane while
    both closers are taken waits for the drain. That needs two aborted
    frames back to back within one drain, the second at least 132 beats
    after the first frame's close. Behind a lone drain of 135 chunks, which
    ends within about 205 cycles, such a close waits up to about 70 cycles,
    but the next beats of that lane are then header and table beats, so a
    cell is refused only if the other lane sends cells meanwhile, which
    slows the lane down accordingly. The case with both lanes draining is
    open.

The unit bench reaches the two stalls that the scenarios
``parity_drain_lanes`` (both lanes close a band of ``Q = 135`` together and
the memory lane follows with a short strided frame alone) and
``abort_behind_drain`` (an abort after the table words behind such a drain,
with only satellite cells after it) were written for: before these changes
they refused cells in 4 of 18 and 4 of 6 seeds, for up to 49 and 30 cycles.

Clocks and resets
-----------------

The core runs at 450 MHz and the satellite port at 225 MHz, asynchronously.
Only the cell FIFO's Gray-coded pointers and the reset states cross between
the two domains. Both resets are asserted asynchronously and released through
synchronizers. Their effect at the ports is in :doc:`interface`.

Port budgets
------------

The large build is synthesized and laid out unit by unit, so the constraints
(``syn/mgz.sdc``) split each cycle between the units at every port. A port
between two units is named after its source and sink, and its signal must
arrive at the sink by a share of the 2,222 ps core cycle. The share is 50%
unless ``syn/mgz.sdc`` lists the connection, by name or by prefix, with its
own share and reason. The sink takes the share as its input delay and the
source takes the rest of the cycle as its output delay. A path from a
register of one unit to a register of another therefore has one period in
all, also when it passes through a unit without a register. That unit has
the difference between its output's share and its input's share, which is
positive for every such path.

For hold, every source keeps its outputs stable for 1% of the cycle (22 ps)
after the clock edge, and every sink counts on exactly that. A flop's
clock-to-output at the fast corner is at least 32 ps, so a registered output
meets it without buffers. The block's own ports (AXI4, AXI4-Lite, the
satellite stream and the interrupts) keep 30% of the cycle for the far side
and 5% for hold. The synthesis runs count port delays from a virtual clock
at the registers and the layout runs from the clock pin of one of the unit's
registers, with the same shares.

These paths pass through a unit without a register:

======  ============================================  =======================================  ======
unit    inputs                                        output                                   budget
======  ============================================  =======================================  ======
regs    ``cellin_regs_code_slot``                     ``regs_cellin_code_hdr``                 45%
regs    ``cellin_regs_code_slot``                     ``regs_cellin_code_bank``                15%
regs    ``cellin_regs_table_set``                     ``regs_cellin_table_bank``               15%
regs    ``cellin_regs_modcod``                        ``regs_cellin_modcod_entry``             45%
regs    ``s_axil_awvalid``, ``s_axil_wvalid``,        ``s_axil_awready``, ``s_axil_wready``,   40%
        ``s_axil_arvalid``                            ``s_axil_arready``
cellin  ``regs_cellin_code_bank``,                    ``cellin_pool_alloc_valid``              15%
        ``regs_cellin_table_bank``
cellin  ``regs_all_global_cfg``,                      ``cellin_pool_alloc_valid``              40%
        ``regs_all_stream_cfg``
cellin  ``regs_all_stream_cfg``                       ``cellin_pool_alloc_req``                30%
cellin  ``regs_cellin_table_bank``                    ``cellin_regs_tbl_rd_addr``              30%
cellin  ``pool_cellin_alloc_rsp_valid``,              ``cellin_regs_bank_admit``               20%
        ``pool_cellin_alloc_rsp``
cellin  ``pool_cellin_alloc_rsp_valid``,              ``cellin_regs_evt``                      35%
        ``pool_cellin_alloc_rsp``
cellin  ``m_axi_rvalid``, ``m_axi_rid``,              ``cellin_regs_err``                      20%
        ``m_axi_rresp``, ``m_axi_rlast``
pool    ``regs_pool_rb_valid``,                       ``pool_regs_rb_ready``                   45%
        ``regs_pool_rb_req``
pool    ``seq_pool_ft_valid``, ``seq_pool_ft_read``,  ``pool_regs_rb_ready``                   35%
        ``seq_pool_ft_subslot``
pool    ``bch_pool_hd_rd_valid``                      ``pool_regs_rb_ready``                   20%
pool    ``out_pool_pop_stream``                       ``pool_out_head``                        55%
seq     ``pool_seq_valid``, ``pool_seq_frame``,       ``seq_regs_desc_rd_valid``               30%
        ``pool_seq_slot_free``
seq     ``ldpc_seq_wb_valid``, ``ldpc_seq_wb``        ``seq_regs_desc_rd_valid``               35%
ldpc    ``seq_ldpc_squash``                           ``ldpc_seq_wb_valid``, ``ldpc_seq_wb``,  15%
                                                      ``ldpc_pool_hd_valid``
======  ============================================  =======================================  ======

The demapper has no such path, because its two room flags are flops (see
Demapper port), so the cell input has the 80% left after them for its pick
by beat kind and its lane pops.

Memories
--------

All RAMs sit behind two wrappers, single-port and one-read one-write, with one
cycle of read latency. Arrays over 4,096 bits map to the PDK's macros, smaller
ones stay in flops. Each wrapper tiles its array with the macro kind that
takes the least area, placement halo included (``mgz_ram_pkg``). The
one-read one-write wrapper picks only fakeregfile_32x46 and
fakeregfile_64x64, because the M4 signal pins of fakeregfile_128x64 lie
24 nm from its own M4 supply stripes and the router cannot reach them within
the design rules.

Both mappings give the macros' own read contract unless an instance asks for
more. Read data is defined only in the cycle after a read, and in the
one-read one-write wrapper only when the word read is not written in the
same cycle. Two parameters widen the contract where a consumer needs it.
``HOLD`` keeps the read data until the next read. ``READ_DURING_WRITE``
states what a read of the word being written gives: ``RDW_NEVER`` (the
default, such a read never happens), ``RDW_UNDEFINED`` (unknown data, which
the consumer discards) or ``RDW_NEW_DATA`` (the new word). In the macro
mapping a hold costs a register as wide as the word, and the new word costs
a copy of the write data, while the flop mapping's read register holds at no
cost. The bound checker ``mgz_ram_1r1w_chk`` asserts in every simulation
that an ``RDW_NEVER`` instance never reads the word being written. In
simulation the flop mapping gives unknown read data outside its instance's
contract, as the macro models do, so a consumer that relies on more fails
its unit bench.

Every instance not listed below keeps the default contract, because its
consumer registers or uses the read data in the cycle after the read and
never reads a word in the cycle it is written.

==========================  ======  =================  =========================================
instance                    HOLD    READ_DURING_WRITE  reason
==========================  ======  =================  =========================================
boundary store data         yes     ``RDW_UNDEFINED``  the update keeps its word while it waits
                                                       for the output buffer, and takes an entry
                                                       written in its read cycle from its own
                                                       forward register
parity word queues          no      ``RDW_UNDEFINED``  a pop of the word pushed in the same
                                                       cycle takes the queue's bypass register
FIFOs (``mgz_fifo``)        no      ``RDW_UNDEFINED``  the head takes a word pushed to the
                                                       address being read from its bypass
                                                       register
BCH error lists             yes     ``RDW_NEVER``      read once a frame and used on every group
hard-decision store banks   no      ``RDW_NEW_DATA``   a register readback may read the group
                                                       that the decoder writes in the same cycle
==========================  ======  =================  =========================================

==========================  =========================  ==========================
memory                      large build                ports
==========================  =========================  ==========================
pool LLR store              6 x 15 banks x 180 x 144   single port each
hard-decision store         6 x 4 banks x 180 x 90     one write, one read
APP memory                  180 x 2,880                one write, one read
check-message RAM           135 x 360 x 16             one write, one read
edge-sign RAM               1,024 x 360                one write, one read
descriptor store            16,384 x 20                one write, one read
table sets                  4,096 x 32                 one write, one read
satellite FIFO              4,096 x 44                 one write, one read
parity row store            8 banks x 288 x 72         one write, one read each
boundary store data         2 x 48 x 144               one write, one read
parity word queues          4 x 16 x 86                one write, one read each
chunk queue                 64 x 163                   one write, one read
==========================  =========================  ==========================

The parity row store has two banks for each parity stream and two streams for
each input lane, and the boundary store one data RAM for each input lane. The
bit deinterleaver keeps in flops its chunk registers, column gathers and slots
(about 23,000 flops for both lanes), transposers (6,912), parity word queues
(about 5,500) and boundary tags. Synthesis of the unit (the synthesis step
of ``make pnr-bitdi``) gives 52,430 flops and 89 fakeregfile_64x64 macros.
