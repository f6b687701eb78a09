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
whole into the slot's banks. First-touch reads of the decoder always win over
chunk writes to the same slot.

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
eight entries and issues from its first four. A frame's stop at its cap or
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
second time and corrected on the way out. A slot is freed after the last write
response of its record.

Clocks and resets
-----------------

The core runs at 450 MHz and the satellite port at 225 MHz, asynchronously.
Only the cell FIFO's Gray-coded pointers and the reset states cross between
the two domains. Both resets are asserted asynchronously and released through
synchronizers. Their effect at the ports is in :doc:`interface`.

Memories
--------

All RAMs sit behind two wrappers, single-port and one-read one-write, with one
cycle of read latency. Arrays over 4,096 bits map to the PDK's macros, smaller
ones stay in flops.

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
==========================  =========================  ==========================
