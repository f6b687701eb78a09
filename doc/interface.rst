Interface
=========

Megrez-FEC is seen by the system through four ports: a register slave, a
memory master, a satellite cell port and interrupt lines. Software loads codes
and tables through the registers, queues memory frames in descriptor rings and
collects decoded frames from output rings. The satellite demodulator pushes
cells into the cell port without flow control. The arithmetic behind each
result is in :doc:`datapath`.

Parameters
----------

The large and the small build are the same RTL with different top-level
parameters.

=============  ===========  ===========  =========================================
parameter      large        small        meaning
=============  ===========  ===========  =========================================
``LANES``      360          90           processing elements in the LDPC core
``STREAMS``    8            2            streams
``SLOTS``      6            3            normal-frame pool slots
``CHIEN_PAR``  90           30           Chien search positions a cycle
=============  ===========  ===========  =========================================

Ports
-----

====================  =====  =========  ==============================================
port                  dir    width      description
====================  =====  =========  ==============================================
``clk``               in     1          core clock, 450 MHz
``rst_n``             in     1          core reset, active low, asynchronous
``sat_clk``           in     1          satellite port clock, 225 MHz, asynchronous
``sat_rst_n``         in     1          satellite port reset, active low, asynchronous
``s_axil_*``          --     32 data    AXI4-Lite register slave, 20-bit address
``m_axi_ar*/r*``      --     128 data   AXI4 master read channels, 40-bit address
``m_axi_aw*/w*/b*``   --     128 data   AXI4 master write channels, 40-bit address
``s_axis_*``          --     32 data    AXI4-Stream satellite cell port, ``sat_clk``
``irq_stream``        out    STREAMS    one level interrupt a stream
``irq_error``         out    1          error interrupt, level
====================  =====  =========  ==============================================

The AXI4-Lite slave has the standard AW, W, B, AR and R channels with
``awprot`` and ``arprot`` (ignored). The AXI4 master carries ``id`` (4 bits),
``len``, ``size``, ``burst``, ``cache`` and ``prot`` on AR and AW, ``last`` on
R and W, ``wstrb`` on W and ``resp`` on R and B. No lock, QoS, region or user
signals are present.

Satellite cell port
~~~~~~~~~~~~~~~~~~~

=========================  =================================================
field                      meaning
=========================  =================================================
``tdata[11:0]``            I, signed
``tdata[23:12]``           Q, signed
``tdata[31:24]``           channel-state weight, unsigned
``tuser[0]``               frame start
``tuser[7:1]``             MODCOD and frame-type code, index into the MODCOD map
``tuser[10:8]``            stream
=========================  =================================================

A frame is the frame-start cell and the cells after it, up to the cell count
``N / b`` given by its code slot and table set. The ``tuser`` fields other than
frame start are read from the frame-start cell only. ``tready`` is high at all
times except while either reset is active or in the two ``sat_clk`` cycles
after it ends. The port never applies backpressure, so a cell presented while
``tready`` is high is always taken.

Memory master
~~~~~~~~~~~~~

Every burst is INCR with ``size`` 4 (16 bytes a beat), ``cache`` 4'b0011 and
``prot`` 3'b000, carries full write strobes and never crosses a 4 KB boundary.
Reads use ``arid`` 0 for descriptors and 1 for cells, and read data of each ID
returns in order. Writes use ``awid`` 0. Several reads and writes can be
outstanding. Any response other than OKAY is an error (see Errors).

Clocks and resets
-----------------

The core and satellite clocks are asynchronous. Only the satellite cell FIFO
and the two reset states cross between them. The core clock must run at its
rate whenever the satellite port is out of reset, because the satellite port
never waits and its clock crossing, which holds eight cells and a ninth in
its output register, is emptied by the core side. Cells that arrive while the
core clock is stopped or slower than the port clock are lost once the
crossing is full, and are counted as overflow losses (see Overflow). Each
reset is asserted asynchronously and released inside the block through a
two-stage synchronizer, so the logic behind a port leaves reset on the second
rising edge of its clock after the reset input rises.

Core reset
  Clears every register to its reset value, invalidates every code-slot header
  (descriptor store, tables and pool contents are left undefined), drops every
  frame in flight and returns the stream indices to zero. While it is active
  the register slave and the memory master drive every ``valid`` and
  ``ready`` low, and the satellite port holds ``tready`` low and empties its
  FIFO. AXI requires both ends of a link to be reset together, so the core
  reset must also reset the interconnect and memory ends of the AXI4 and
  AXI4-Lite links. A request presented before the block leaves reset waits
  and is accepted by the ordinary handshake afterwards.

Satellite reset
  Holds ``tready`` low, empties the FIFO from both sides and drops the
  satellite frame in assembly (counted as DROP_SAT_RESET, its index spent).
  The memory lane, the decoder and the output run on.

A system that cannot reset its interconnect with the core quiesces first:
set PAUSE on every stream, wait until STATUS.IDLE reads 1, and only then
assert ``rst_n``.

Operation
---------

Loading a code
~~~~~~~~~~~~~~

Each of the 32 code slots and each of the 32 table sets has two banks, one
active and one shadow. Software writes the shadow bank of a code-slot header
and the descriptors it points at, or the shadow bank of a table set, and
then writes the slot (set) number to CODE_COMMIT (TABLE_COMMIT). The shadow
bank becomes active and the other bank becomes the shadow bank. A frame uses
the banks that were active when it was admitted, for its whole life, and
counts in their in-flight count from admission until its slot is freed.

A write is refused with SLVERR, has no effect and is counted in
REFUSED_WRITES and ERR_CAUSE.REFUSED_WRITE when it targets

* a code-slot header bank or table-set bank that is active,
* a bank whose in-flight count is not zero,
* a descriptor address inside ``[DESC_BASE, DESC_BASE + DESC_COUNT)`` of a
  valid code-slot header bank that is active or has frames in flight.

Memory frames
~~~~~~~~~~~~~

A stream whose SOURCE is memory owns a descriptor ring of DESC_SIZE entries
of 32 bytes at DESC_BASE. Software fills entries and advances DESC_WR. The
engine consumes entries from DESC_RD, in order, and advances DESC_RD once it
has read a descriptor. Entries from DESC_RD to DESC_WR - 1 (modulo
DESC_SIZE) are pending and the ring is empty when the two are equal.

The memory lane picks the next enabled memory stream, round-robin, among
those with a pending descriptor, not paused and below their slot quota, and
reads its descriptor and admits it while the frame before it still streams.
While any satellite stream is enabled, it takes a slot only if a whole normal
slot stays free afterwards. It then reads the cells and streams them to the
demapper at up to one cell a cycle. The frame's header and its 64 table words
reach the demapper in the 65 cycles after the last cell of the frame before
it, and its first cell in the cycle after them, when the demapper, the
memory and the satellite lane do not hold the lane back. A frame whose table
set has CLASS 2 (rotated) takes one cycle more before its first cell, because
the lane holds each cell until the next one arrives (see the Q delay in
:doc:`datapath`).
DESC_RD advances when the frame is admitted, and the frame index is given
then. A descriptor read for a stream that is paused or disabled before
admission stays in the ring. A memory frame whose code-slot header is invalid,
or whose cell count differs from ``N / BITS``, is admitted without reading
its cells and finished with error code CODE_INVALID or CELL_COUNT. An invalid
header gives CODE_INVALID whatever the cell count, since the frame length is
then unknown.

Satellite frames
~~~~~~~~~~~~~~~~

When a frame-start cell reaches the head of the satellite FIFO, the MODCOD map
entry for ``tuser[7:1]`` gives a code slot and a table set. The frame is
admitted if the entry is valid, the stream is enabled with SOURCE satellite,
not paused, below its slot quota and a slot of the frame's size is free.
Otherwise its cells are discarded up to the next frame start and it is counted
by the first cause that applies, in this order: UNMAPPED (invalid map entry,
invalid code-slot header, or a table set whose BITS is outside 2 to 12 or does
not divide N), DISABLED (CTRL.ENABLE 0, stream disabled or SOURCE memory),
PAUSED, QUOTA, then NO_SLOT. QUOTA applies whenever the stream already holds
its quota of normal slots, even if no slot is free either, unless the frame is
a short frame that fits a free quarter of a slot the stream holds. Its frame
index is spent in every case, so software sees the gap.

A frame in assembly is dropped in the same way when a new frame start arrives
before its last cell (EARLY_START), when the FIFO overflows (OVERFLOW), when
the frame has had no cell waiting at the FIFO head for SAT_GAP_TIMEOUT core
cycles, if not zero (GAP), or at a satellite reset (SAT_RESET). A frame held
back by the demapper is never timed out. A satellite reset counts only the
frame in assembly at the FIFO head. Frames queued behind it are emptied
without an index or a count, as cells lost on the port would be. A frame is
never spliced with another.

Overflow
~~~~~~~~

The FIFO takes a cell only while at least two of its 4,096 entries are free.
When a cell finds fewer, the FIFO stops taking cells and records the loss
with a marker entry, written into the last free entry at once or, if none is
free, as soon as the demapper frees one:

* a lost cell that is not a frame start drops the frame in assembly
  (OVERFLOW, counted once, its index already spent at admission),
* every lost frame start is counted as an OVERFLOW drop of the stream in its
  ``tuser[10:8]`` and spends that stream's next index, also when several are
  lost back to back before a marker fits.

With the core clock at its rate the FIFO can still fill when the port sends,
back to back, dropped frames of up to seven cells or frames cut short to fewer
than about 84 cells. The lane spends about 8 core cycles on a dropped frame and
about 84 on an admitted one besides one cycle for each of its cells, while the
port brings a cell every two core cycles. Their losses count as OVERFLOW, like
those of frames that arrive before the FIFO has drained.

Cells that follow a loss are discarded up to the next frame start that finds
room. Cells that find the clock crossing in front of the FIFO full, which
happens only while the core clock is stopped or slower than the port clock,
are lost and counted by the same rules. The port side then keeps
the loss and hands it to the FIFO as markers once the core side drains the
crossing. Lost frame starts are kept as a count for each value of the stream
field and written as one marker for each field, the lowest field first,
after the marker of the frame in assembly. Each marker is then taken apart
into one drop for each frame start it holds, in arrival order within a
stream, so indices stay in arrival order within a stream and a frame that
arrives after the losses gets the index after theirs. A marker holds up to
65,536 frame starts of one field. More lost before it is written are counted
modulo 65,536, so DROPS then misses multiples of 65,536 while the index, which
is modulo 2^16 itself, stays right. A lost frame start whose stream field is
STREAMS or more raises SAT_PROTOCOL instead, like any such frame start.

SAT_PROTOCOL is raised for a cell without frame start outside any frame
(cells discarded after a drop do not count) and for a frame start whose
stream field is STREAMS or more. Such cells are discarded without a drop
count or an index.

Frame indices
~~~~~~~~~~~~~

Every stream numbers its frames from 0 after reset, in order of their first
cell (memory: descriptor order), modulo 2^16. A dropped satellite frame spends
its index. NEXT_INDEX reads the next index to be given.

Decoding and output
~~~~~~~~~~~~~~~~~~~

Frames are decoded in the order in which their last LLR is written into the
pool. The chunks of one frame reach the pool in no fixed order. A decoded frame waits in its stream's done queue. The output unit serves
the done queues round-robin and skips a stream whose output ring is full, so
frames of one stream leave in order and a stalled stream does not hold the
others. A stream's output ring of OUT_SIZE records of 8,192 bytes at OUT_BASE
(4 KB aligned) is full when ``(OUT_WR + 1) mod OUT_SIZE == OUT_RD``. After the
last write response of a record, OUT_WR advances and a completion event is
raised. Software consumes records and advances OUT_RD.

Iteration limits
~~~~~~~~~~~~~~~~

Each stream has an iteration cap (ITER.CAP) and a budget (ITER.BUDGET). A
frame takes both from ITER at its admission, so a later write applies only to
frames admitted after it. Every frame completes its first iteration. When the decoder is about to start
iteration ``i + 1`` of a frame (``i >= 1``), it stops with stop reason cap if
``i >= CAP``. Otherwise it continues if a whole normal slot is free or if
``i < BUDGET``, and else stops with stop reason budget. The stop reason is
converged instead whenever iteration ``i`` converged (:doc:`datapath`).

Slot quota
~~~~~~~~~~

QUOTA limits the number of normal slots that hold any frame of the stream (a
normal slot holding one or more of its short frames counts once). The
effective limit is ``min(QUOTA, SLOTS - 1)``, so one stream never holds every
slot. Short frames are placed first into a normal slot that already holds
short frames of the same stream, then into one holding other short frames,
and only then into an empty slot.

Pause, flush and bypass
~~~~~~~~~~~~~~~~~~~~~~~

PAUSE stops the stream from taking new frames after the one in assembly.
Satellite frames of a paused stream are dropped (DROP_PAUSED). A write of 1 to
FLUSH also discards the stream's pending descriptors (DESC_RD jumps to DESC_WR)
and the frames of the stream that wait in the pool for the decoder, except
the one at the head of the decode queue. Frames in assembly, being decoded
or written out finish. A discarded frame writes no record and raises no
event, so its index is a gap. STATUS.IDLE of the stream reads 1 once
nothing of the stream remains in flight. BYPASS makes the stream's frames skip
decoding: the record carries the raw hard decisions of the whole codeword.

Interrupts
~~~~~~~~~~

Completion events are coalesced per stream. IRQ_STATUS.PENDING is set when
IRQ_COUNT completions (a value of 0 acts as 1) have been raised since it was
last cleared, or when at least one has been raised and IRQ_TIMEOUT core cycles
(if not zero) have passed since the first of them (PENDING rises TIMEOUT + 1
to TIMEOUT + 2 cycles after the first completion). ``irq_stream[s]`` is
PENDING of stream ``s``. Writing 1 clears it and the coalescing count. A
completion raised before that write takes effect is cleared with the count,
even if PENDING has not yet risen, and one raised in that cycle or later
counts toward the next PENDING. Software therefore clears IRQ_STATUS before
it reads OUT_WR.
``irq_error`` is high while ``ERR_CAUSE & ERR_ENABLE`` is not zero.

Concurrent requests
~~~~~~~~~~~~~~~~~~~

=================================================  ==========================================
requests that meet                                 outcome
=================================================  ==========================================
commit and a frame admission in the same cycle     the admission uses the bank active before
                                                   the commit and counts in its in-flight count
write to a bank in use                             refused with SLVERR, counted
descriptor write inside an in-use range            refused with SLVERR, counted
pause or flush written while a frame starts        the register write takes effect in the cycle
                                                   its response is sent; a frame admitted
                                                   in that cycle or before proceeds
counter read and its increment in one cycle        the read returns the value before the
                                                   increment, which is not lost
two drops in one cycle                             both counted
register write and read in the same cycle          the write is served first
descriptor register access and a decoder read      the decoder goes first; the register
                                                   access waits
pool readback and a decoder first-touch read       the decoder goes first; the readback waits
                                                   (the register read is held)
=================================================  ==========================================

Register map
------------

Addresses are byte addresses, every register is 32 bits wide and only
full-word accesses (``wstrb`` 4'b1111) are supported. A write with another
strobe, to an unmapped address or to an address whose bits [1:0] are not 0,
and a read of an unmapped or unaligned address, get DECERR and have no effect
(a read returns 0). A write to a read-only register is ignored and answered
OKAY, and a read of a write-only register returns 0. Reserved bits read 0,
also in table-set words, where they are stored as 0. Counters are 32 bits,
wrap, and are cleared only by core reset; a counter changes two cycles after
its event. In-flight counts are 6 bits wide. Words 4 to 7 of a code-slot
header read 0 and are refused like the rest of their bank. When a write and a
read are presented together, the write goes first: a read is not taken while
AWVALID or WVALID is high.

=================  ========================  =========================================
address            block                     layout
=================  ========================  =========================================
0x00000-0x000FF    global                    below
0x00100-0x001FF    code bank in-flight       0x100 + 4 * (2 * slot + bank), RO
0x00200-0x002FF    table bank in-flight      0x200 + 4 * (2 * set + bank), RO
0x00400-0x005FF    MODCOD map                0x400 + 4 * modcod
0x00800-0x00FFF    code-slot headers         0x800 + 64 * slot + 32 * bank + 4 * word
0x01000-0x01FFF    stream contexts           0x1000 + 0x200 * stream + offset;
                                             streams STREAMS and above unmapped
0x04000-0x07FFF    table sets                0x4000 + 256 * (2 * set + bank) + 4 * word
0x10000-0x1FFFF    descriptor store          0x10000 + 4 * entry
=================  ========================  =========================================

Global registers
~~~~~~~~~~~~~~~~

======  ===============  ======  ======  ===========================================
offset  name             access  reset   fields
======  ===============  ======  ======  ===========================================
0x000   ID               RO      --      0x4D475A01
0x004   BUILD            RO      --      [15:0] LANES, [19:16] STREAMS, [23:20] SLOTS,
                                         [31:24] CHIEN_PAR
0x008   CTRL             RW      0       [0] ENABLE: frames are admitted only while 1
0x00C   STATUS           RO      --      [0] IDLE: no frame in assembly, in the pool
                                         or being written and no AXI transfer pending;
                                         [1] SAT_RESET: satellite side in reset
0x010   ERR_CAUSE        RW1C    0       one sticky bit a cause: [0] REFUSED_WRITE,
                                         [1] SAT_DROP, [2] SAT_PROTOCOL, [3] TABLE,
                                         [4] CELL_READ, [5] DESC_READ, [6] RECORD_WRITE
0x014   ERR_ENABLE       RW      0       same bits, enables ``irq_error``
0x018   REFUSED_WRITES   RO      0       count of refused register writes
0x01C   VERSION          RO      --      [7:0] PATCH, [15:8] MINOR, [23:16] MAJOR of
                                         the release (0x00010100 for release 1.1)
0x020   CODE_COMMIT      WO      --      [4:0] code slot whose banks swap
0x024   TABLE_COMMIT     WO      --      [4:0] table set whose banks swap
0x028   CODE_ACTIVE      RO      0       bit s: active bank of code slot s
0x02C   TABLE_ACTIVE     RO      0       bit s: active bank of table set s
0x030   SAT_GAP_TIMEOUT  RW      0       [23:0] core cycles without a cell before a
                                         satellite frame in assembly is dropped; 0 off
0x040   RB_SELECT        RW      0       [6:0] WORD, [14:7] GROUP, [19:15] SUBSLOT,
                                         [24] HD: pool readback address
0x044   RB_DATA          RO      --      the selected pool word (see Pool readback)
======  ===============  ======  ======  ===========================================

Code-slot header
~~~~~~~~~~~~~~~~

======  =======  ===================================================================
word    name     fields
======  =======  ===================================================================
0       CFG      [0] VALID, [1] SHORT (16,200-bit frame), [2] MS_MODE (0 normalized,
                 1 offset), [7:4] MS_PARAM, [11:8] T (BCH errors, 1 to 12)
1       DESC     [13:0] DESC_BASE, [30:16] DESC_COUNT (circulants, 1 to 1,024)
2       SHAPE    [7:0] LAYERS (1 to 135), [15:8] K_GROUPS (K / 360)
3       BCH      [15:0] N_BCH, [31:16] K_BCH
4-7     --       reserved
======  =======  ===================================================================

All header words reset to 0, so every slot starts invalid. A frame that maps
to an invalid header is dropped (satellite, DROP_UNMAPPED) or finished with
error code CODE_INVALID (memory).

Descriptor store
~~~~~~~~~~~~~~~~

Entry ``e`` at 0x10000 + 4e holds one circulant: [7:0] GROUP, [16:8] SHIFT
(0 to 359), [17] LAST_IN_LAYER, [18] STAIRCASE (no edge at check row 0),
[19] REPEAT (same group as the previous entry of the layer). The meaning of
each field is in :doc:`datapath`. The entries of a code are
DESC_BASE .. DESC_BASE + DESC_COUNT - 1, in decoding order, and its last
entry ends a layer.

Table sets
~~~~~~~~~~

=======  =======  ==================================================================
word     name     fields
=======  =======  ==================================================================
0        MOD      [1:0] CLASS (0 exhaustive search, 1 square QAM, 2 rotated
                  square QAM), [7:4] BITS per cell (2 to 12), [13:8] POINTS
                  (1 to 32), [21:16] SHIFT
1        QAM      [11:0] STEP A
2        ILV      [1:0] MODE (0 sequential, 1 column-row), [4] PARITY_REORDER,
                  [12:8] COLUMNS (1 to 24)
3        ROWS     [15:0] rows per column
4        ROT_I    [11:0] U1, [23:12] U2, signed lattice basis of the I component
5        ROT_Q    [11:0] V1, [23:12] V2, signed lattice basis of the Q component
6-7      --       reserved
8-39     POINT    word 8 + j: [11:0] I, [23:12] Q, [28:24] LABEL of point j
40-63    COLUMN   word 40 + c: [15:0] TWIST of column c, [20:16] DEMUX entry D[c]
=======  =======  ==================================================================

The bit deinterleaver serves these table sets:

* CLASS 0 with BITS 2 to 5, CLASS 1 with an even BITS from 2 to 12,
* CLASS 2 on the memory lane only, with BITS 2, 4, 6 or 8 and a basis whose
  points stay in the signed 12-bit range, that is
  ``(2**h - 1) * (|U1| + |U2|) <= 2047`` and
  ``(2**h - 1) * (|V1| + |V2|) <= 2047`` with ``h = BITS / 2``,
* MODE 0, with PARITY_REORDER only if ``BITS <= Q <= 135``,
* MODE 1 with COLUMNS equal to BITS or twice BITS and at most 24,
  ROWS * COLUMNS equal to N, every TWIST below ROWS and a DEMUX list that
  uses every column,
* MODE 1 with PARITY_REORDER only if at most two columns hold parity bits,
  those columns have no twist and ``Q <= 72``.

Any other table set, or K_GROUPS not below the frame's group count, ends the
frame with error code TABLE, on either lane. A satellite frame mapped to a
CLASS 2 table set whose BITS passes the admission check (BITS 2 to 12 and
dividing N) is therefore admitted, takes its cells and ends with TABLE. A frame whose cells do not add up
to exactly N LLRs ends with error code CELL_COUNT. A memory frame whose
descriptor cell count is wrong ends with CELL_COUNT before any table check,
and one whose cell read fails ends with CELL_READ, also when its table set
cannot be served.

MODCOD map
~~~~~~~~~~

Entry ``m`` at 0x400 + 4m: [4:0] CODE_SLOT, [12:8] TABLE_SET, [31] VALID.
Reset value 0.

Stream context
~~~~~~~~~~~~~~

Offsets within the 512-byte block of stream ``s`` at 0x1000 + 0x200 * s.

======  ===============  ======  =========  ========================================
offset  name             access  reset      fields
======  ===============  ======  =========  ========================================
0x000   CTRL             RW      0          [0] ENABLE, [1] SOURCE (0 memory,
                                            1 satellite), [2] BYPASS, [3] PAUSE
0x004   FLUSH            WO      --         [0] write 1 to flush
0x008   STATUS           RO      --         [0] IDLE, [1] RING_STOPPED
0x010   DESC_BASE_LO     RW      0          [31:5] descriptor ring address [31:5]
0x014   DESC_BASE_HI     RW      0          [7:0] address [39:32]
0x018   DESC_SIZE        RW      0          [15:0] entries
0x01C   DESC_WR          RW      0          [15:0] producer index (software)
0x020   DESC_RD          RO      0          [15:0] consumer index (engine)
0x030   OUT_BASE_LO      RW      0          [31:12] output ring address [31:12]
0x034   OUT_BASE_HI      RW      0          [7:0] address [39:32]
0x038   OUT_SIZE         RW      0          [15:0] records
0x03C   OUT_WR           RO      0          [15:0] producer index (engine)
0x040   OUT_RD           RW      0          [15:0] consumer index (software)
0x050   NOISE_SCALE      RW      0x0100     [15:0] noise scale of satellite frames
0x054   ITER             RW      0x0A32     [7:0] CAP, [15:8] BUDGET
0x058   QUOTA            RW      SLOTS-1    [2:0] normal slots the stream may hold
0x060   IRQ_COAL         RW      0x1        [7:0] COUNT, [31:8] TIMEOUT (core cycles)
0x064   IRQ_STATUS       RW1C    0          [0] PENDING
0x068   NEXT_INDEX       RO      0          [15:0] index of the stream's next frame
0x100   FRAMES_IN        RO      0          frames admitted
0x104   FRAMES_OUT       RO      0          records completed, lost ones
                                            included
0x108   ITERATIONS       RO      0          sum of ITERATIONS of records with
                                            STOP 0, 1 or 2
0x10C   NONCONVERGED     RO      0          records with STOP 1 or 2
0x110   BCH_CORRECTED    RO      0          sum of corrected bits of frames that
                                            did not fail
0x114   BCH_FAILED       RO      0          frames with BCH failure
0x118   FRAME_ERRORS     RO      0          records with a non-zero error code
0x11C   RECORDS_LOST     RO      0          records with a write error
0x120   DROPS            RO      0          0x120 + 4 * cause, one counter a cause
======  ===============  ======  =========  ========================================

NONCONVERGED counts the records whose stop reason is cap or budget (STOP 1
or 2), that is frames that the decoder ran and that did not converge. A record
lost to a write error counts in FRAMES_OUT, ITERATIONS, NONCONVERGED and the
BCH counters like any other record. Bypass
frames and frames with a non-zero error code (STOP 3) are never counted in
NONCONVERGED or ITERATIONS.

Drop causes: 0 NO_SLOT, 1 QUOTA, 2 UNMAPPED, 3 PAUSED, 4 EARLY_START,
5 OVERFLOW, 6 GAP, 7 SAT_RESET, 8 DISABLED (stream not enabled for satellite).
RING_STOPPED is set when a descriptor read fails and is cleared by a flush.

Pool readback
~~~~~~~~~~~~~

RB_SELECT names a word of a pool subslot. Subslot ``4p + q`` is quarter ``q``
of normal slot ``p``; a normal frame lives in subslot ``4p``. With HD = 0,
WORD ``w`` (0 to 71) of group GROUP returns the channel LLRs of lanes
``5w`` to ``5w + 4``, lane ``5w + n`` in bits [6n+5:6n]. With HD = 1, WORD
``w`` (0 to 11) returns the hard decisions of lanes ``32w`` to ``32w + 31``,
lane ``32w + n`` in bit ``n`` (lanes past 359 read 0). Words past the group,
groups past the slot's 180 group rows and subslots past ``4 * SLOTS`` read 0.
Reading RB_DATA fetches the word. The contents of a slot that is free or
filling are undefined.

Memory formats
--------------

Descriptor ring entry
~~~~~~~~~~~~~~~~~~~~~

Entry ``i`` is 32 bytes at DESC_BASE + 32i (little-endian words).

====  ================================================================
word  fields
====  ================================================================
0     [31:4] cell buffer address [31:4] (16-byte aligned)
1     [7:0] cell buffer address [39:32]
2     [15:0] cell count
3     [4:0] CODE_SLOT, [12:8] TABLE_SET, [22:16] MODCOD (reported only)
4     [15:0] noise scale
5-7   reserved
====  ================================================================

Cells in memory have the satellite ``tdata`` layout, four to a 16-byte beat,
cell ``4n + k`` in bits [32k+31:32k] of beat ``n``. The cell count must be
``N / BITS``.

Output record
~~~~~~~~~~~~~

Record ``i`` is 8,192 bytes at OUT_BASE + 8192i. Its first 16 bytes are the
status, then the payload follows. Payload bit ``j`` is bit ``7 - (j mod 8)``
of byte ``16 + j div 8``. Only the beats up to the one holding the last
payload bit are written, and unused bits of that beat are 0.

====  =================================================================
word  fields
====  =================================================================
0     [15:0] INDEX, [18:16] STREAM, [19] SHORT, [26:20] MODCOD,
      [27] BYPASS, [28] LANE (0 memory, 1 satellite)
1     [7:0] ITERATIONS, [9:8] STOP (0 converged, 1 cap, 2 budget, 3 none),
      [13:10] BCH_CORRECTIONS, [14] BCH_FAIL, [19:16] ERROR
2     [16:0] payload bits
3     reserved, 0
====  =================================================================

ERROR codes: 0 none, 1 TABLE, 2 CELL_READ, 3 CELL_COUNT, 4 CODE_INVALID. A
frame with a non-zero error code carries no payload (word 2 is 0), STOP 3,
BCH_CORRECTIONS 0 and BCH_FAIL 0, and ITERATIONS as far as the decoder got
(0 when it never reached the decoder). A bypass frame has ITERATIONS 0,
STOP 3 and no BCH result. An OUT_SIZE of 0 counts as a full ring.

Errors
------

===================================  ==============================================
error                                outcome
===================================  ==============================================
register write refused               SLVERR, REFUSED_WRITES, ERR_CAUSE.REFUSED_WRITE
unmapped or partial register access  DECERR, no effect
descriptor read error                the stream's ring stops (RING_STOPPED),
                                     ERR_CAUSE.DESC_READ; flush restarts it
cell read error                      the frame finishes with ERROR CELL_READ,
                                     ERR_CAUSE.CELL_READ, also when its table
                                     set cannot be served
table error (group at or above       the frame finishes with ERROR TABLE,
N / 360, shift above 359, more       ERR_CAUSE.TABLE; the decoder never hangs
layers than LAYERS or than 135,
DESC_COUNT 0 or
above 1,024, repeat flag on a
different group, a group again
in a layer other than as a
flagged repeat right after it,
a group more than four
times in a layer, final entry
without LAST_IN_LAYER, layer degree
above 32, unservable table set)
record write error                   the record is counted in RECORDS_LOST, OUT_WR
                                     still advances, ERR_CAUSE.RECORD_WRITE
satellite drop                       DROPS[cause], ERR_CAUSE.SAT_DROP
===================================  ==============================================
