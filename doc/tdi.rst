Time and cell deinterleaver
===========================

The time and cell deinterleaver (``mgz_tdi``) takes the TI blocks of
time-interleaved streams from the cell input, stores each one in its stream's
TI buffer in LPDDR, reads it back one FEC block at a time and offers each FEC
block, cell-deinterleaved, to the memory lane. The cell input keeps the ring
reader, the copy reads on the system port and the admission of every frame.
This unit is built and tested on its own and is not yet part of either build.
Its shared definitions are in ``rtl/tdi/mgz_tdi_pkg.sv``.

TI block shape
--------------

A TI block holds N_FEC FEC blocks of N_cells cells, with N_cells = N / BITS
(N is 64,800 or 16,200 from the code slot, BITS from the table set). The
transmitter writes FEC block r column by column into COLS consecutive columns
of a matrix of N_r = N_cells / COLS rows and N_c = COLS x N_FEC columns, and
reads the matrix row by row. The cell input delivers the cells in that row
order. Before the time interleaver, cell q of FEC block r was moved to
L_r(q) = (L_0(q) + P(r)) mod N_cells. N_d is the width with
2^(N_d - 1) < N_cells <= 2^N_d, 11 to 15 for every legal N_cells.

==================  ================================================================
term                definition
==================  ================================================================
L_0 candidate i     top bit ``i mod 2`` over the (N_d - 1)-bit register R_i; low bit
                    j is bit ``perm[j]`` of R_i
R_i                 R_0 = R_1 = 0, R_2 = 0...01; R_(i+1) is R_i shifted one place
                    toward bit 0 with the parity of ``R_i & taps`` in the top bit
L_0(q)              the q-th candidate below N_cells
P candidate k       the N_d-bit reversal of counter value k
P(r)                the r-th P candidate below N_cells
==================  ================================================================

The taps and permutation of each N_d are loaded (``mgz_tdi_gen_t``). Taps
must include bit 0. Of two consecutive candidates of either kind at least one
is below N_cells.

LPDDR layout
------------

A stream's region has its base and size in 128-byte units. It holds two TI
buffers of half the region each: entry e starts at ``base * 128 + e * size *
64`` bytes. Inside a TI buffer the matrix is padded to ``rows`` rows, N_r
rounded up to a multiple of the tile height B, and stored as ``bands =
rows / B`` bands of B rows.

=========  ===================================================================
N_c        B
=========  ===================================================================
1 to 512   16
513-1024   8
1025-2048  4
=========  ===================================================================

Band k starts at byte ``k * pitch * 64``, where ``pitch = ceil(B * N_c /
16)`` is the band length in 64-byte bursts. Inside a band, tile c holds the B
cells of column c in row order, and tiles follow in column order, so cell
(row, column) is at byte ``(row div B) * pitch * 64 + (column * B + row mod
B) * 4``. A padded TI block takes ``bands * pitch * 64`` bytes. DVB-T2 limits
a TI block to 2^19 + 2^15 cells, and with COLS = 5 the smallest TI buffer that
takes every such TI block is 2,245,632 bytes (short 256-QAM, N_FEC = 275).
Other COLS values need other sizes (2,246,720 bytes for the same TI block with
COLS = 3). The unit itself checks only the padded size against the TI buffer.
Padding cells are written with unspecified values.

Every access on the LPDDR port is an INCR burst of four 16-byte beats
(``len`` 3, ``size`` 4), 64-byte aligned, with every strobe set, on ID 0.
The write side writes each band as ``pitch`` consecutive bursts. The fill of
FEC block r reads, in every band, the COLS adjacent tiles of columns ``COLS *
r`` to ``COLS * r + COLS - 1``, widened to 64-byte boundaries, and drops the
beats outside them.

Take
----

The cell input presents a TI descriptor (``mgz_tdi_take_t``) for one cycle
on ``cellin_tdi_take_valid`` only when ``tdi_cellin_ti_free`` is set for the
stream, and never while an earlier take is unanswered or in the cycle of its
answer. Every entry is free after reset. The unit answers with
``tdi_cellin_take_done`` for one cycle at most 64 cycles later. With
``tdi_cellin_take_copy`` set the cell input then copies the cells. Otherwise
the TI block is refused and no LPDDR access is made for it. The checks, in
this order:

=================================================================  ============
condition                                                          error
=================================================================  ============
code slot not valid                                                CODE_INVALID
BITS not one of 2, 3, 4, 5, 6, 8, 9, 10, 12                        TABLE
cell count not N_FEC x N_cells                                     CELL_COUNT
N_FEC 0 or above 1,023, COLS 0 or above 8, N_cells not a multiple  TABLE
of COLS, N_c above 2,048, no generator loaded for N_d, padded
size above half the region
=================================================================  ============

A refused TI block gives N_FEC error frames when N_FEC is 1 to 1,023 and one
otherwise, each offered with N_cells 0, and its error event comes after the
take's answer. Every TI block taken, refused or not, holds one of the
stream's two TI buffer entries and records its code and table banks, its
generator words and the stream's COLS, region base and region size as read at
the take. It counts in its banks' in-flight counts from
``tdi_regs_bank_take``, in the cycle after ``tdi_cellin_take_done``, until it
leaves with the ADMIT or LEAVE outcome of its last FEC block. Its TI buffer
entry is free from the next cycle, in which ``tdi_regs_bank_release`` and its
block event are given. A stream's entries are used in turn.

Copy
----

The copies follow the order of the accepted takes. The unit reports free
corner-turn room in beats on ``tdi_cellin_copy_room``. The cell input issues a
read of n beats (1 to 16) only after it has reserved them with
``cellin_tdi_copy_reserve`` and ``cellin_tdi_copy_beats``, which it may do in
any cycle in which n is at most the room shown. The room falls by n in the next
cycle. Every reserved beat is delivered once, with no ready:
``cellin_tdi_copy_valid`` with four cells in ``cellin_tdi_copy_data`` (cell
4n + k in bits [32k+31:32k] of beat n of the TI block). The last beat of a TI
block has ``cellin_tdi_copy_last`` and may hold fewer cells. A beat with
``cellin_tdi_copy_error`` fails the TI block with CELL_READ. The cell input
may end such a copy early, with ``cellin_tdi_copy_last`` on a later beat, but
still delivers every beat it reserved. A whole copy has
ceil(N_FEC x N_cells / 4) beats, ceil(r x N_c / 4) of them in the last band,
which holds r = N_r - (bands - 1) B rows. A copy with no error beat that ends
on any other beat also fails the TI block with CELL_READ.

The write side takes up to four cells a cycle into a corner-turn ring of
16,384 cells, in whole bands, and writes each complete band to LPDDR in tile
order. The last band of a TI block is complete after its last row. A TI block
becomes readable once every write response of its bursts has returned OKAY. Any
other response fails it with DDR_WRITE, and any read response other than OKAY
fails its FEC block with DDR_READ. After a copy or write error the write side
issues no further burst of that TI block and takes and discards its remaining
copy beats. Write responses return in order and each counts for the TI block
whose burst it answers. A first burst of a later TI block that has not gone
out when the error is seen waits until every response still due has
returned, and bursts of a later TI block that are already out are
unaffected.

Fill
----

There are two FEC buffers of 8,192 words of four cells. A fill stores FEC
block r column by column: cell (row, c) of its COLS columns goes to cell
address ``c * rows + row``, and each beat that is kept is one whole word.

The next FEC block to fill is chosen round-robin among the streams whose head
TI block is readable or failed and whose ``pool_tdi_stream_room`` is set. A
stream's FEC blocks are filled in order, and the two buffers may hold
consecutive FEC blocks of one stream, even across a TI block boundary. A FEC
block of a failed TI block takes a buffer with no read and is offered with the
TI block's error. A read error response fails the FEC block alone with
DDR_READ. After an error or a dropped fill, the read beats still due are
discarded before any beat of the next fill is stored.

Offer and read-out
------------------

A full buffer that holds its stream's next FEC block to leave is offered
(``mgz_tdi_offer_t``). When both do, the one whose fill was chosen first goes
first. The offer is stable while ``tdi_cellin_offer_valid`` is set, stays
valid while locked and falls in the cycle after ADMIT or LEAVE. The
cell input locks it with a one-cycle ``cellin_tdi_offer_take`` and ends the
lock with a one-cycle ``cellin_tdi_offer_done`` and an outcome, in the same or
a later cycle:

===========  =================================================================
outcome      meaning
===========  =================================================================
TDI_ADMIT    admitted; the cells follow (only for an offer with no error)
TDI_LEAVE    passed as an error frame or dropped; no cells
TDI_RETURN   not admitted yet; the offer stays and may be taken again
===========  =================================================================

The read-out runs one FEC block at a time, so ADMIT may come no earlier than
the cycle in which the last cell of the FEC block admitted before it is
taken. The cell input can lock the next offer earlier, and the header and
table beats that follow the last cell at the lane cover the read-out's start.

An offer that is not locked is withdrawn when its stream has no pool room and
another stream's FEC block could go instead (the other buffer is full with a
stream that has room, or another stream has a FEC block to fill and pool
room). Its stream's next fill goes back to the withdrawn FEC block, and a
later FEC block of the same stream in the other buffer is dropped with it. The
offer falls in the cycle after the withdrawal, which is never a cycle with
``cellin_tdi_offer_take``.

Each stream has one P counter. At ADMIT, P(r) is the candidate of the counter,
or of the counter plus one when that is N_cells or more. At ADMIT and at
LEAVE the counter moves past that candidate, and it restarts at 0 after the
last FEC block of a TI block. A withdrawn FEC block leaves the counter as it
was.

After ADMIT the buffer is read at one address a cycle. The address generator
looks at the next two L_0 candidates, takes the first and steps once when it
is below N_cells, and otherwise takes the second and steps twice. L_0(q) +
P(r) is reduced by one conditional subtraction. The column c is found by
comparing the result with ``N_r``, ``2 N_r``, ..., and the cell address is ``c
* rows + (L_r(q) - c * N_r)``. Cells leave on ``tdi_cellin_cell_valid`` with
``cellin_tdi_cell_ready``, ``tdi_cellin_cell_last`` on cell N_cells - 1, and
one cell a cycle while ready is held. The read-out keeps its RAM pipeline in a
skid buffer, so no cell is lost or repeated. The buffer is free after its last
cell has left, and may be offered again in the meantime only once it is full.

Ports
-----

=================================  ======  ==================================================
port                               dir     meaning
=================================  ======  ==================================================
``regs_tdi_cfg[STREAMS]``          in      ``mgz_tdi_cfg_t``: region base and size, COLS
``regs_tdi_gen[5]``                in      generator words for N_d 11 to 15
``regs_tdi_gen_valid[5]``          in      generator loaded
``cellin_tdi_take_valid``          in      TI descriptor taken
``cellin_tdi_take``                in      ``mgz_tdi_take_t``
``tdi_cellin_ti_free[STREAMS]``    out     the stream's next TI buffer entry is free
``tdi_cellin_take_done``           out     take answered
``tdi_cellin_take_copy``           out     copy the cells; 0 means refused
``tdi_cellin_copy_room``           out     free corner-turn beats
``cellin_tdi_copy_reserve``        in      reserve ``cellin_tdi_copy_beats`` beats
``cellin_tdi_copy_beats``          in      1 to 16
``cellin_tdi_copy_valid``          in      copy beat
``cellin_tdi_copy_data``           in      four cells
``cellin_tdi_copy_error``          in      the beat's read failed
``cellin_tdi_copy_last``           in      last beat of the TI block
``pool_tdi_stream_room[STREAMS]``  in      pool room for the stream's next frame
``tdi_cellin_offer_valid``         out     FEC block on offer
``tdi_cellin_offer``               out     ``mgz_tdi_offer_t``
``cellin_tdi_offer_take``          in      offer locked
``cellin_tdi_offer_done``          in      lock ended
``cellin_tdi_offer_outcome``       in      ``mgz_tdi_outcome_e``
``tdi_cellin_cell_valid``          out     cell
``tdi_cellin_cell``                out     32-bit cell as copied
``tdi_cellin_cell_last``           out     last cell of the FEC block
``cellin_tdi_cell_ready``          in      cell taken
``tdi_regs_bank_take``             out     ``mgz_bank_use_t`` at a take
``tdi_regs_bank_release``          out     ``mgz_bank_use_t`` when a TI block ends
``tdi_regs_evt``                   out     ``mgz_tdi_evt_t``: TI block ended, error by cause
``m_ddr_*``                        both    AXI4 master, 128-bit data, 40-bit address
=================================  ======  ==================================================

``tdi_regs_evt`` gives one error event for a failed or refused TI block with
its cause, one for each fill that ends with DDR_READ, and one block event
when a TI block's last FEC block leaves. It carries at most one error event a
cycle, and events that meet wait in a queue of four. A FEC block that is
withdrawn after a DDR_READ fill and fails again when it is read again counts
twice.

Files
-----

========================  ==========================================================
file                      job
========================  ==========================================================
``mgz_tdi.sv``            unit top, wiring only
``mgz_tdi_take.sv``       take checks, shape and region, the TI block record
``mgz_tdi_blocks.sv``     TI buffer entries, fill choice, offers, outcomes,
                          withdrawal, P counters, bank and counter events
``mgz_tdi_turn.sv``       corner-turn ring, room and reservations
``mgz_tdi_write.sv``      band bursts, write responses, error drain
``mgz_tdi_fill.sv``       read bursts, beat selection, error and drop drain
``mgz_tdi_fecbuf.sv``     the two FEC buffers
``mgz_tdi_readout.sv``    read-out pipeline and skid buffer
``mgz_tdi_addr.sv``       L_0 generator, shift and column search
``mgz_tdi_chk.sv``        bound assertions at the unit's ports and internal wires
``mgz_tdi_order_chk.sv``  assertions on the control's ports, also used by the proof
========================  ==========================================================
