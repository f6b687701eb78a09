Verification
============

The block is checked against one transaction-level reference model, written
in Python with NumPy and galois from this specification by engineers who do
not read the RTL. The model writes the register loads, the cells and the
expected output records of each test into vector files, which the
SystemVerilog testbenches read. Where the model and the RTL disagree, the
specification decides which one is fixed.

Correctness rests on three invariants:

* every frame reported as converged satisfies all parity checks of its code,
  checked with galois from the descriptor list, independently of the model,
* per stream, records leave in index order with none lost or duplicated,
* hard decisions, iteration counts and status words match the model bit for
  bit (a frame cut by the iteration budget is replayed in the model at the
  reported count).

Testbench
---------

The top-level testbench is built from modules, tasks and bus-functional
models: an AXI4-Lite master, an AXI4 memory slave with random latency and
backpressure on every channel, a satellite source in its own clock, an
interrupt watcher, a scoreboard and a cycle watchdog that fails a hung test.
It runs under Verilator, which also measures coverage, and under the
project's simulator from the same sources. Tests start from a random initial
state with assertions on. Assertions sit in checker modules bound to each
unit.

The random mixes cannot see the pool's state at the instant a satellite frame
is dropped, so they check its cause (QUOTA before NO_SLOT) only where the
frame starts and record writes at the ports put the stream's held slots on
one side of its quota for every instant at which the decision can fall, and
accept either cause for the other drops (``dv/tb/README.rst``).

The register block, the cell input, the input datapath (demapper and bit
deinterleaver), the pool with the output unit, the decoder, the BCH decoder
and the RAM wrappers also have benches of their own, because their corner
cases are hard to reach from the ports. The
Berlekamp-Massey stage has a further bench that loads syndrome sets drawn
directly rather than computed from a received word, so that the final length
``L`` also exceeds ``t``. Its expected ``L`` and locator zero pattern come
from a separate textbook Berlekamp-Massey over galois fields.

A frame's last pass fetches nothing behind its final layer, so an entry that
waits there for a descriptor waits for ever. The decoder bench runs a short
code of its own whose final layer has two entries waiting on the layer
before while the last two, LAST_IN_LAYER among them, issue ahead
(``strand_cap``, ``strand_conv``, ``strand_end``), and the same frame at
CAP 1 between a hard frame and a frame whose first descriptor names a group
past N / 360 (``chain_*``). The top-level tests ``last_pass_*`` run a code of
the same shape in both builds on either lane, converging in its cap
iteration, with a frame queued behind and ahead of such a faulty frame, and
fail when a record comes later than the testbench's bound (see the known
issues). Every one of them failed on the sequencer before it took such runs
as whole and passes now.

The decoder bench also runs the descriptor limits of :doc:`interface` at
their edges. A run of four occurrences of a group in a layer, 135 layers and
a layer of degree 32 decode, and a run of five, 136 layers (with LAYERS 136)
and a degree of 33 end with TABLE, each followed at once by a good frame
(``run_*``, ``layers_*``, ``degree_*``). Behind a CAP 1 frame or a bypass
frame, whose successor is fetched ahead, frames whose lists break a rule
among their first entries end with TABLE and the frames behind them decode
(``*_ahead``, ``group_late``, ``fault_next``). The model's descriptor check
must name the intended rule for every one of these lists, or the generator
stops. In the large build a shift of 360, a repeat flag on another group, a
run of five and a three-entry list without LAST_IN_LAYER are found while the
frame is still fetched ahead, and those frames fail unless the bench sees
that. A group's second touch and a layer past LAYERS are found there only
once the frame is taken (in the small build while it is fetched ahead), and
a group past N / 360 at entry 20 always after it, so those carry no such
check.

Time deinterleaver bench
~~~~~~~~~~~~~~~~~~~~~~~~

The time and cell deinterleaver is not yet in either build, so its unit bench
(``make test-tdi``, ``dv/unit/tdi``) is its only test at its ports. The
model's transmitter writes each case's TI blocks (``dv/tests/cases/tdi/tdi_unit.json``),
the expected take answers and error-frame counts, the FEC blocks in decoding
order and the LPDDR bytes of the layout. The bench plays the cell input
(takes, reservations against the corner-turn room and copy beats with a
random read latency and injected read errors), the memory lane (offers taken,
returned, admitted or passed, random ready, pool room per stream that it can
take away to force withdrawals) and the register block, with the LPDDR model
behind the port. Its scoreboard checks every cell of every admitted FEC
block in each stream's order, the error frames with their codes and counts,
the bank take and release events, the counter events and the LPDDR bytes a
TI block. The 42 tests run at eight and at two streams, and the rate tests
assert one cell a cycle inside each FEC block and at least 0.8 cell a cycle
over 40. ``make test-tdi-addr`` runs the address generator alone and inside
the read-out on jobs of every N_d and DVB-T2 FEC block size against the
model.

Lint
----

``make lint`` checks that every SystemVerilog file is as the formatter writes
it, then runs Verilator (``--lint-only -Wall``) and slang on each build with
the bound checkers of ``rtl/sim_checkers.f``, so the checkers are read bound
to the design as in simulation. The time deinterleaver, in neither build yet,
is linted alone at eight and two streams with its checkers bound
(``make lint-tdi``). A warning from either tool fails the target
(slang runs with ``-Werror``). Every waiver carries its reason, in
``rtl/lint/waivers.vlt`` or beside the lines it covers. In the checkers the
waivers cover struct fields that a checker does not check, the ports of a RAM
checker whose wrapper allows a read of the word being written, and the reset,
which checkers sample as data. Because the checkers are bound, a design
signal that only a checker reads counts as used and is not reported.

Register header
---------------

``make test-header`` compiles ``include/mgz_regs.h`` with gcc (``-std=c99
-Wall -Wextra -Werror -pedantic``) and compares every define in it with the
register map of the testbench package ``dv/tb/tb_pkg.sv``, whose definitions
are written from :doc:`interface`. The preprocessor lists the header's
defines and a generated C program prints their values. slang elaborates the
package and evaluates its address functions, so neither side is read as
text. Each value must be an unsigned 32-bit constant that keeps its value
inside a larger expression, and each mask must be one run of ones starting
at its shift. Each address macro is compared with its package function at
every combination of the arguments 0, 1, 2, 5 and 31, which checks its base
and strides. A define without a package counterpart fails, and so does a
package parameter or ``*_reg`` function without one in the header (the AXI
response codes excepted). Package names are the header's without ``MGZ_``,
apart from the older ``REG_``, ``SC_``, ``ERRB_`` and ``SCTRL_`` names and
four more that the script maps by name. The register unit bench and the
top-level register tests take the addresses of mapped registers, the
stream-context offsets, field masks and reset values from the same package,
so the comparison covers the values they check. The reset value of QUOTA (``SLOTS - 1``) depends on the
build and is computed in the benches.

===================================  ==========================  =====================
case                                 expected                    target
===================================  ==========================  =====================
308 defines of the header (297       every value equal to the    ``make test-header``
values, 10 address macros and the    package's, and no package
include guard)                       definition left unmatched
===================================  ==========================  =====================

Input datapath bench
--------------------

The input-path bench (``dv/unit/inpath``) drives the demapper and the bit
deinterleaver with cell-input beats and checks every demapper beat, chunk and
frame end against ``inpath_ref.py``, a reference written from
:doc:`datapath`. The demapper's output beats must also leave in the order in
which it took their input beats, across both lanes, because it has one latency
for every class. Each scenario of ``INPATH_RUNS`` runs with its own seed.
Runs with ``no_stall`` hold the pool ready and fail on any cell that the
demapper refuses while the input offers one every cycle. The plusargs of the
other runs set how often the pool is ready, its long holds and the gaps in the
input.

The bench sends both lanes' beats as one stream in a fixed order, so a beat
that the demapper refuses holds back the beats behind it of either lane. A
stall at a lane's frame boundary therefore refuses cells only where the beats
behind it are the other lane's cells, as in ``abort_behind_drain``, which
ends the memory lane with the aborted frame. ``parity_drain_lanes`` and
``abort_behind_drain`` refused cells (4 of 18 and 4 of 6 seeds) before the
parity drain priority and the spare closer, and the listed seeds are among
those that did.

``abort_behind_drain_lanes`` closes a band of ``Q = 135`` on each lane and
sends that lane's next two frames, each ended after its table words, at full
rate behind it (CELL_COUNT and CODE_INVALID on the memory lane, drops on the
satellite lane), so that the second closes while the band still drains. A
read error and a drop after a few cells and good frames of both lanes
follow. Its run at full pool rate fails unless a close waits for its lane's
previous close on each lane (``expect_stall`` 128). The aborts of
``abort_behind_drain_next`` come at half the lane's rate, and in its runs of
seeds 90 and 100 no close waited for the lane's previous close.

``drain_beside_strided`` drains a band of ``Q = 135`` on the memory lane
while the satellite lane reads a strided frame of ``Q = 13`` at full rate.
With the draining lane's chunks ahead of every parity chunk of the other lane
once its next frame has started, seeds 7, 19 and 34 refused cells for 25, 22
and 37 cycles (after 40, 37 and 52 cycles of parity guard stall), and seeds
2, 3 and 6 passed with 60 to 62 cycles of it. With the draining lane ahead of
the other lane's drain only, all six pass without a guard stall. Seeds 7, 19
and 2 are in the run list.

Rotated frames (class 2) are driven as the memory lane hands them on after
the Q pairing, each cell with its own I and Q weight. The reference finds
their raw metrics by enumerating every lattice point, and the generator stops
unless the model's raw metrics and LLRs are equal to these on every cell. It
then writes the model's values. Cells lie near random lattice points, 15% of
them anywhere in range, with independent random weights that are 0 in about a
tenth of the cells and 255 in about a twentieth on either component. The first 16 cells of a frame take I
and Q of -2048 and 2047 with weights of 0 and 255 on either component. Class 2
table sets carry random POINTS, STEP and point words, and class 0 and 1 frames
between rotated ones carry a random basis in words 4 and 5, all of which those
classes ignore. The LLRs of a rotated frame that the bit deinterleaver refuses
are not specified, so only the kind, lane and last flag of its beats are
checked, and the frame must end with TABLE.

The demapper's output queue (36 entries) and the bit deinterleaver's chunk
queue (16) are both instances of the common FIFO. The FIFO's bound checker
(``mgz_fifo_chk``) keeps a queue of the words pushed and not yet popped, and
asserts in every cycle that the head is the oldest of them, that the count
equals their number, that no push meets a full FIFO without a pop, and that
each pointer equals its own count of pushes or pops modulo the depth. The
36-entry queue thus has its wrap from 35 to 0 checked on every pass. The BCH
decoder's output queue of four words is a further instance, and the BCH bench
loads the same checker.

===================  ======  ==================================================================
scenario             seeds   case
===================  ======  ==================================================================
``rot_short``        45, 46  every rotated size in short frames, bases at the range limit
``rot_normal``       47      every rotated size in normal frames at the DVB-T2 angles
``rot_lanes``        48, 49  rotated frames among class 0 and 1 frames, both lanes busy
``rot_table_error``  50      TABLE for a satellite frame, BITS 3 and 10, a basis one step out
``rot_reset_mid``    51, 52  a core reset among the cells of a rotated frame
``rot_shift_ends``   53, 54  every rotated size at SHIFT 0 with low scales and weights, and at
                             SHIFT 63 with the largest products
``rot_scale_max``    55      every rotated size twice at noise scale 65,535, at the usual SHIFT
                             and at SHIFT 0 with a singular basis
===================  ======  ==================================================================

The last two scenarios exist for the ends of the weighting step. At SHIFT 0
the frames use a basis of a few units, noise scales of 1 to 3 and weights of
at most 4, apart from the usual shares of 0 and 255 and the corner cells, so
that their LLRs fall on both sides of the clamp. At SHIFT 63 and at SHIFT 0
with the largest scale, most frames have a singular basis (both components on
one lattice axis at the range limit). Its corner cells lie up to 4,095 steps
from the points on both components, which gives raw metrics of up to 33 bits
and products of up to 49 bits, and the other axis's bits tie at zero. The
generator counts, from the model's
raw metrics, the LLRs clamped at each sign, the nonzero LLRs below the clamp,
the products rounded to zero and the largest product of every frame, prints
them in the log of the run's reference vectors, and fails the run if a frame
misses the case it is there for.

The three runs of these scenarios add 15 s of CPU time to ``make
test-inpath`` with ``INPATH_JOBS=2`` on two cores of the shared machine, where
the 40 runs before them took 209 s.

Input-rate tests
----------------

The demapper and the bit deinterleaver must take one cell a cycle for a whole
frame at every modulation. The top-level input-rate tests watch both inputs
through a monitor bound into ``mgz_top``. A frame runs from its first cell
offered to its last cell taken, and a beat refused in that span counts
against the frame of its own lane. The monitor keeps each frame's refused
cycles and its longest run of consecutive refused cycles at each input. Every
test fails on any refused cycle inside a frame and on a frame that does not
reach the demapper whole, and compares every record with the model.

======================  ======================================================
test                    frames
======================  ======================================================
``input_rate``          normal frames of every modulation on both lanes at
                        once, also checking the gap between memory frames
``input_rate_memory``   the same frames on the memory lane alone, back to back
``input_rate_rotated``  rotated normal frames of every size on the memory lane
                        while the satellite lane sends
``input_rate_short``    short frames on every stream of the build: square
                        QPSK to 4096-QAM, 8PSK, 16APSK, 32APSK and the four
                        rotated sizes on the memory lane, and the nine
                        satellite modulations back to back at one cell a
                        satellite cycle, 53 frames in all, so that the pool
                        turns over
``input_rate_onepass``  short 4096-QAM frames of one pass each (CAP 1 or
                        bypass), back to back on the memory lane and at one
                        cell a satellite cycle on the satellite lane, filling
                        quarters of normal slots whose other quarters are
                        being decoded
======================  ======================================================

``input_rate_short`` prints each frame's longest refused run and the worst of
all (``INPUT RATE SHORT``), and fails unless every frame of the case reaches
the demapper exactly once. It passes in both builds, with no cell refused at
either input. ``input_rate_onepass`` prints the same figures
(``INPUT RATE ONEPASS``) and passes in both builds, with no cell refused at
either input. In ``make test-top-input_rate_onepass TB_CONFIG=large`` 21 of
its 24 memory frames were filled while another quarter of their normal slot
was being decoded, with 659 cycles of chunk backpressure from the pool. With
``TB_CONFIG=small`` 13 of 14 were, in each of its two cases, with 36 cycles
when the memory stream is capped and 45 when it is in bypass.

The bound checkers assert the rules that these tests rest on in every
simulation: the two beats after a header at the cell input's port are its
own table words, offered without a gap (``header_run_back_to_back``), the
demapper takes a header or table beat only behind at most 20 beats, and the
pool reads a first-touch group only in the first cycle of its run and keeps
the run's subslot and group after it (``a_ft_read_in_run``,
``a_ft_run_held``). The top-level checker (``mgz_top_chk``) asserts that
the bit deinterleaver's chunk queue holds at most 52 chunks
(``a_queue_bound``) and prints its largest count of the run. In
``input_rate_onepass`` and ``input_rate_short`` that count was 13 and 11
with ``TB_CONFIG=large`` and 2 and 2 with ``TB_CONFIG=small``, so these
tests neither raise the first-touch hold (48) nor come near the bound.
The pool bench holds first-touch runs of one to eight
cycles and writes chunks to the run's slot meanwhile. The decoder bench has
no pool, so its pool model checks the same rule at the sequencer's port and
fails the run (``first_touch_port``) on a read without a first-touch issue
or on a first-touch issue without a read that does not continue the run
before it on the same subslot and group. The pool bench's
``back_to_back_ends`` ends frames on consecutive cycles, so that a frame
enters the decode queue in the cycle the queue hands one on, once behind a
single frame and once behind several, and it fails unless both happen. The
earlier tests of ``make sim-poolout`` made neither.

LPDDR model
-----------

The time deinterleaver's LPDDR port is served in its benches by
``dv/tb/tb_lpddr.sv``, an AXI4 slave in the core clock with a sparse memory of
16-byte beats. A cell that was never written reads as ``0xDD`` above bits 25
to 2 of its byte address. Each of the ``BANKS`` banks (8) keeps one open row.
A burst's bank is its address divided by ``ROW_BYTES`` (2,048) modulo
``BANKS``, and its row is its address divided by ``ROW_BYTES * BANKS``. A
burst to the open row of its bank is a hit. Any other burst is a miss and
opens its row.

Reads and writes each complete in order. A read is accepted at its AR
handshake, and a write once both its AW handshake and its last W beat have
been taken, in either order. Bursts start in the order in which they were
accepted, at most one read and one write a cycle, and none in a refresh
window. A burst that nothing holds back starts in the cycle in which it is
accepted. A write is stored when it starts, and a read takes its data then,
so a read that starts in the same cycle as a write sees it. The first read
beat or the write response is offered the hit or miss latency after the
start, which the master sees one clock edge later. Further read beats follow
one a cycle while ``rready`` is high and no stall is drawn. Refresh takes the
last ``length`` cycles of every ``period``, counting clock edges from time 0,
and closes every row. Up to 64 reads and 64 writes are outstanding, and up to
256 write beats may wait for their requests.

================================  ============================================================
knob                              effect
================================  ============================================================
``set_latency(hit, miss)``        cycles from a burst's start to its first read beat or its
                                  write response (20 and 40)
``set_refresh(period, length)``   refresh windows, off with 0 (the default)
``set_stalls(aw, w, ar, r, b)``   percentage of cycles in which a channel's ready is low, or
                                  in which a read beat or write response is not yet offered,
                                  drawn with ``$urandom`` from the bench's seed (0 by default)
``hold_aw`` to ``hold_b``         the channel makes no progress from the next clock edge, and
                                  a beat already offered stays until it is taken
``inject_write_error(addr)``      the next burst accepted that covers ``addr`` answers SLVERR
``inject_read_error(addr)``       the same for reads
``inject_write_error_nth(n)``     the n-th write burst accepted after the call answers SLVERR
``inject_read_error_nth(n)``      the same for reads
``expect_violations``             a violation is printed and counted, with no ``$error``
``peek_cell``, ``poke_cell``      backdoor access to the 32-bit cell at a byte address
``clear_counters()``              zeroes the byte, burst and row counters
================================  ============================================================

A write that answers SLVERR leaves memory as it was. A read that answers
SLVERR gives it on every beat, with the memory's data.

======================================  ==========================================================
result                                  counted
======================================  ==========================================================
``bursts_written``, ``bytes_written``   at each write response, the bytes of its W beats
``bursts_read``, ``bytes_read``         at each read beat taken, a burst at its last beat
``row_hits``, ``row_misses``            at each burst's start
``violations``, ``rule_violations``     every violation, and by rule
``reads_outstanding``,                  bursts accepted and not yet answered, and ``idle()``
``writes_outstanding``                  when none are and no write beat waits
======================================  ==========================================================

Every request and write beat taken is checked. A failure calls ``$error`` and
counts once in ``violations`` and once under its rule. Strobe failures count
once a burst.

=============  ======================================================================
rule           failure
=============  ======================================================================
BURST          burst type not INCR
LEN            ``len`` not 3
SIZE           ``size`` not 4 (16 bytes)
ALIGN          address not 64-byte aligned
STROBE         a write beat with any strobe clear
LAST           ``wlast`` before the fourth beat or missing on it, and apart from that a
               W burst whose length differs from its request's
ID             an ID other than the first one seen in the direction since time 0
HANDSHAKE      ``awvalid``, ``wvalid`` or ``arvalid`` dropped, or its payload changed,
               before its ready
UNKNOWN        an unknown valid or ready, or unknown bits in a request taken
=============  ======================================================================

A burst that breaks a rule is still served, so that a bench does not hang. It
has ``len + 1`` beats at consecutive 16-byte addresses from its address
rounded down to 16 bytes, whatever its type and size, and W beats are split
into bursts at ``wlast`` (or after 256 beats). Strobes are applied byte by
byte. A reset drops every burst in flight, lowers every ready and valid and
closes every row. Memory, counters, knobs, pending injected errors and the
IDs seen are kept.

``make test-lpddr`` runs the model's own bench (``dv/unit/lpddr``). Its master
has random gaps of its own, and every read beat is compared with the bench's
own copy of what was written or poked, or with the fill of an unwritten cell.

=======================  ===================================================================
test                     checks
=======================  ===================================================================
``patterns``             300 writes and 450 reads with 30% stalls on every channel at both
                         ends, reads of poked data during the writes, and the counters
``backdoor``             ``peek_cell`` and ``poke_cell`` against bursts, and the fill
``latency_rows``         160 single bursts, reads and writes (some with their data ahead
                         of the request), each answered exactly at its hit or miss
                         latency at two settings, and the row counters equal to the
                         bench's own count
``row_counts``           200 pipelined writes, then 200 reads, with stalls, against the
                         bench's count
``mixed_rows``           300 writes and 300 reads at once with stalls and refresh, every
                         start worked out from the handshake times by the rules above,
                         the counts against the bench's and no answer ahead of its latency
``refresh``              900 single reads, 800 of them at every phase of a short period
                         and its window edges, each answered exactly when the bench's own
                         window rule puts its start, with rows closed by refresh, then a
                         steady read stream whose data stops in the middle of every
                         window, and which has no gap with refresh off
``holds``                each hold alone, with no handshake on the held channel (or
                         nothing offered) for 300 cycles while the others go on
``errors_by_address``    SLVERR on the one write and the one read covering the addresses,
                         memory unchanged by the failed write, each injection used once
``errors_by_count``      SLVERR on the third write and the fifth and sixth reads, with
                         stalls
``violations``           a misaligned read and write, a wrong length on each side, partial
                         strobes merged byte by byte, and a wrong burst type, size and ID,
                         each counted under its rule and nothing else
``outstanding``          exactly 64 reads accepted while ``rready`` is held low
``reset``                bursts in flight dropped, answered writes kept, traffic after it
``same_cycle``           a write and a read of one burst taken in the same cycle, where the
                         read returns the new data
=======================  ===================================================================

Every test other than ``violations`` also fails on any violation. The bench
passed on seeds 1 to 20. ``make test-lpddr-planted`` plants 22 bugs one at a
time in copies of the model (latencies, refresh, the bank map, hits, error
injection, the checks, the read limit, a hold, ``rlast``, strobes, the
counters, more than one write started a cycle, a window one cycle early, and a
read that starts ahead of a write in the same cycle) and fails unless each of
them fails a test of the bench.

Running
-------

``make test`` runs the model's self-tests, the unit benches and the top-level
tests on fixed seeds and ends with one line ``N passed, N failed``. A failing
test stays in the suite and is named in :doc:`known_issues`. ``make
mutants`` applies each deliberate test bug of ``dv/mutants/mutants.tsv`` alone
to a copy of the tree of its own, ``MUTANT_JOBS`` copies at a time, and runs
the test named for it. The rows that ``make mutants-equiv`` proves equivalent
are not run.

The top-level tests run on the flop mapping of the RAM wrappers. ``make
test-top-macros`` and ``make test-top-macros-large``, both part of ``make
test``, run ``mem_qpsk``, ``both_lanes``, ``modes_psk`` and ``readback`` on
the macro mapping that synthesis uses, with the macro models of
``rtl/common/macros``. The models give unknown read data after a write or an
idle cycle and on a register-file read of the word being written, because
the macros' Liberty views define none of these. The flop mapping gives
unknown data in the same cycles in simulation, unless the instance holds its
read data or returns the new word, so a unit that relied on more than its
instance's contract can fail its unit bench as well. The unit benches run in
Verilator and the top-level tests hold ``mgz_top`` in two states, so there
the unknown value becomes random bits, which a narrow word can match by
chance (:doc:`known_issues`). The RAM bench runs both
mappings side by side, in Verilator (``make test-ram``) and in four states
in the simulator (``make sim-ram``), where it also requires unknown data
outside each case's contract.

CI runs ``.ci/run``. It installs make, gcc and the Python packages, checks that
every tool it calls is present (the synthesis tool and the simulator through
``make tools-check``), and makes the vector sets that the steps
share, first and alone, because the BCH set takes about 4.5 GB while it is
made. The run stops there and fails if any set fails to build. It then runs
``make lint``, ``make test``, ``make elab``, ``make mutants``, ``make
mutants-equiv``, ``make formal``, ``make test-verilator`` and ``make
coverage`` side by side, each with its log in ``build/ci``. Coverage reuses
the builds and runs of the other steps. Its top-level tests start once
``make test-verilator`` has built their model. Once ``make test`` has ended,
the report takes the unit benches' data files and their suites' verdicts
from that run instead of running the benches again (``make coverage
COV_UNITS_FROM=build/ci/steps.start``). The test runner judges the records
that ``make test`` left after the stamp that ``.ci/run`` writes before its
steps, by the same rules as in ``make test``, and a suite with no such
record fails coverage. Without ``COV_UNITS_FROM``, ``make coverage`` runs
the unit suites itself. The run fails when any step fails, and it ends
with each step's exit code, wall time and CPU time.

Within the steps the work is spread over the cores that ``nproc`` reports.
``make test`` makes the builds and vector sets that its suites share with
``make -j`` first, then runs the suites side by side (``TEST_JOBS``). Each
top-level target runs its tests in the simulator as one batch, which
compiles the design once for the tests that share their build options and
then runs every test from that build as a process of its own, ``TB_JOBS`` at
a time with one simulator thread each (``tools/README.rst``). Each test keeps
its own seed, random start state, log, time limit (``TB_TIMEOUT``) and
verdict, and a test that the batch leaves without an exit code fails. The
``powerup`` tests, whose start state comes from their own seed, get a
compile each, and ``modes_parity``, whose parity checker reads the test's
own dumps while it runs, runs alone after the batch. ``make mutants`` runs
``MUTANT_JOBS`` mutants at a time, each test stopping at its first failing
run. The input-path bench runs its scenarios ``INPATH_JOBS`` at a time. The
reference vectors of its scenarios depend on ``inpath_ref.py`` and the model
alone, so they are one of the vector sets (``make inpath-refs``, a folder a
run in ``build/inpath/ref``), made once under a lock and read by ``make
test-inpath``, ``make sim-inpath`` and every mutant copy, which gets them
with the decoder and BCH sets. A run whose vectors are missing fails, and a
failure to make them leaves the bench without a result. The runner prints
each suite's wall and CPU time.

The batch was measured with ``make test-top`` and ``make test-top-large`` on
the tree before it (a process a test) and on the tree with it, both trees
side by side so that both saw the same load: once on the whole shared
8-core machine with ``TB_JOBS=1``, and once with each tree confined to two
cores of its own (``taskset``) with ``TB_JOBS=2``, as in CI. All 50 tests of
each build passed in every run, and every log held the same lines (the same
seeds, checks and cycles).

=========================  ================================  ================================
CPU time                   8 cores, ``TB_JOBS=1``            2 cores each, ``TB_JOBS=2``
                           (process a test, batch)           (process a test, batch)
=========================  ================================  ================================
``make test-top``          1,246 s, 838 s                    1,056 s, 897 s
``make test-top-large``    1,738 s, 1,122 s                  1,467 s, 1,487 s
=========================  ================================  ================================

With free cores, a test run as a process of its own took more CPU time than
its single simulator thread, so the batch saved most there. Confined to two
cores, as in CI, the batch saved 15% in the small build and nothing
measurable in the large one. There a compile took about 2.6 s of CPU time
(five short tests of the small build on one core took 13.6 s as processes
and 3.1 s as a batch), and the batch's own processes also take CPU time
while it lasts (51 s, its compiles included, in the first 642 s of a
small-build batch). On the whole machine, five short tests took 23 s of CPU
time as a batch in the large build against 8 s in the small one, so in the
large build the saved compiles are a smaller share. CPU times on that
machine varied by half between runs of the same tree (691 s and 1,029 s for
``make test-top`` a process a test, ``TB_JOBS=3``, run one after the other),
so only runs side by side are compared here.

Every Verilator model is compiled from one C++ file for each piece of
Verilator's output (``--output-groups 0``), with its large functions split
(``--output-split-cfuncs``), so that the compiles of one build spread over
the cores. Given build jobs, Verilator otherwise merges the pieces into one
file a job, and one such file of the decoder bench took over 20 minutes.
Every unit bench is built once, with coverage and its C++ at ``-O0``, and
the same build serves ``make test`` and ``make coverage``. The decoder bench,
whose throughput runs are long, and the input-path bench, whose scenarios
run for seconds each, compile the fast-path part of their models at ``-O1``
and the rest without optimization. ``make test-verilator`` builds
the small top under Verilator with coverage, the files that evaluate the
design at ``-O1`` and the rest of its C++ at ``-O0``
(``dv/coverage/fast_path.mk``), and runs ``mem_qpsk`` on it, so the
testbench keeps building and running in Verilator as well as in the
project's simulator. ``make coverage`` reuses that build and that run.
Every model compiles the same runtime files of Verilator, so these compiles
go through ccache where it is installed (``dv/runtime_cache.mk``), with the
cache in ``build/ccache``, and a model whose flags match an earlier one's
takes its objects from there. ``.ci/run`` installs ccache.

The decoder bench's optimization was chosen on its large build, timed on two
cores of the 8-core machine that nothing else used. Both builds gave the same
coverage data, and the runs passed the same 67 tests.

==========================  ====================  ====================
decoder bench, large build  ``-Os``, merged       ``-O1``, split
==========================  ====================  ====================
build, wall and CPU         1,509 s, 1,792 s      208 s, 364 s
directed run                29 s                  13 s
throughput run (hazard)     105 s                 45 s
==========================  ====================  ====================

Without optimization the same runs took 95 s and 446 s.

The input-path bench's two builds were measured with ``make test-inpath``,
side by side on the shared machine, one scenario at a time each
(``INPATH_JOBS=1``). The scenario runs include the reference vectors that
``inpath_ref.py`` writes for each. Both builds passed the same 32 scenarios
with the same logs apart from their timing lines, and their coverage data
files were identical byte for byte.

=====================  ==============  ===================
input-path bench       ``-O0``         ``-O1`` fast path
=====================  ==============  ===================
build, CPU             99 s            141 s
32 scenarios, CPU      447 s           140 s
=====================  ==============  ===================

The top-level coverage model of ``make test-verilator``, split, took 574 s
of wall time and 877 s of CPU time on two otherwise idle cores. Merged, as
before, it took 941 s of CPU time on cores shared with other work, so the
split costs no CPU time there. ``mem_qpsk`` runs for 363 s on it. A build of
the same model with its fast-path files at ``-O1`` (``COV_TB_CFLAGS=-g0``
and ``-MAKEFLAGS OPT_FAST=-O1`` added to ``VERILATOR_SPLIT``) was stopped
after 30 minutes on two cores that nothing else used, with 79 of its 118
files compiled and one of them alone past 11 minutes of CPU time.

Most of that model's C++ holds the testbench's coroutines, in files of up to
29 MB, while a profile of ``mem_qpsk`` put most of its time in the
functions that evaluate the design, which lie in 40 files that hold no
coroutine. ``dv/coverage/fast_path.mk`` compiles these 40 files at ``-O1``,
with a precompiled header of their own, and the rest at ``-O0``. The two
builds were compared on two cores of the shared machine. Only the compiles
of the 40 files differ, and side by side, one core each, they took 135 s of
CPU time at ``-O0`` and 253 s at ``-O1``, its header included. ``mem_qpsk``
ran on both builds at once on one core. The other 14 tests of the coverage
set ran one after another on each build, both series started together, the
``-O0`` build on one core and the fast-path build on the other. Every test
passed on both builds with the same log, apart from Verilator's timing
lines, and wrote the same coverage data file, byte for byte. The machine was
busier than in the measurement above (617 s for ``mem_qpsk`` at ``-O0``
against 363 s), and the fast-path build took 44% of the ``-O0`` build's CPU
time over the 15 tests.

========================  ==========  ============
test, CPU                 ``-O0``     fast path
========================  ==========  ============
``mem_qpsk``              617 s       312 s
``bypass``                155 s       70 s
``error_irq``             168 s       85 s
``frame_errors``          149 s       74 s
``modes_budget``          192 s       96 s
``stats``                 505 s       234 s
``axi_errors``            58 s        25 s
``out_backpressure``      109 s       48 s
``regs_access``           4 s         2 s
``reset_core_traffic``    163 s       60 s
``reset_core_reads``      628 s       235 s
``reset_sat_traffic``     118 s       46 s
``sat_drop_unmapped``     224 s       79 s
``rotated_count``         126 s       51 s
``rotated_sat``           180 s       73 s
all 15                    3,396 s     1,490 s
========================  ==========  ============

The runtime cache was measured on five unit-bench models with the same
flags: the register block's two builds, the RAM bench and the pool-output
bench's two builds. Each set was built from nothing in a build folder of its
own, both sets at once on one core of the shared machine (``make -j1
BUILD=DIR`` with the five binaries as goals, and ``RUNTIME_CCACHE=`` to
build one set without the cache). They took 387 s of CPU time without the
cache and 298 s with it, and four of the five models took all five runtime
objects from the cache. In a run of ``make test-prepare`` without the cache,
13 models compiled the runtime, with three sets of flags, for 212 s of CPU
time out of 1,274 s, so the cache saves about 160 s there, less where two
models with the same flags compile it at once.

``.ci/run`` was timed twice on a clean clone with an empty ``HOME`` and
``CI=true``, confined to two cores of the shared 8-core machine
(``taskset``). The first run, on the tree before the simulator batch and the
input-path bench's ``-O1``, was made while ``make pnr`` used the other six
cores, up to 13 GB of the 23 GB of memory with it. It passed in 4,477 s
(74.6 minutes) from its start, within the CI limit of 80 minutes and far
from the aim of 30. The second run, on the tree with both changes, was made
while other work kept the machine's load average between about 6 and 18. It
passed in 5,408 s (90.1 minutes), above the limit. In both runs the
installation of packages took about 8 s, because they were already present,
and on a new machine it takes longer. A later run of the first run's steps
on eight cores, on the tree with the test runner's last change, passed in
1,351 s. The steps took:

========================  ==================  ==================
step                      first run           second run
                          (wall, CPU)         (wall, CPU)
========================  ==================  ==================
``make test-vectors``     234 s, 440 s        281 s, 532 s
``make elab``             31 s, 6 s           36 s, 7 s
``make mutants-equiv``    361 s, 81 s         474 s, 106 s
``make lint``             518 s, 114 s        641 s, 142 s
``make mutants``          530 s, 369 s        675 s, 476 s
``make formal``           1,312 s, 465 s      1,528 s, 527 s
``make test-verilator``   2,264 s, 1,129 s    2,538 s, 1,288 s
``make test``             4,121 s, 4,843 s    4,933 s, 5,590 s
``make coverage``         4,235 s, 1,266 s    5,119 s, 1,852 s
========================  ==================  ==================

Together the steps used 8,713 s of CPU time in the first run and 10,520 s
in the second, so two cores can finish no sooner than about 73 and 88
minutes, and the run is bound by its CPU time, not by the order of its
steps. The steps that neither change touches took 13% to 46% more CPU time
in the second run than in the first, so the CPU time of the same work grew
with the machine's load, and the two runs' totals do not measure the
changes. The side-by-side measurements above do. Within ``make test`` the
shared builds took 1,384 s and 1,597 s of CPU time and the suites the rest,
most of it in the top-level tests in the simulator:

==============================  ==========  ==========
suite, CPU                      first run   second run
==============================  ==========  ==========
``test-top-large``              1,473 s     1,855 s
``test-top``                    1,103 s     1,165 s
``test-inpath``                 343 s       145 s
``test-top-macros-large``       109 s       199 s
``test-top-macros``             82 s        159 s
``test-decoder-issue``          150 s       221 s
``test-decoder-hazard``         83 s        98 s
``model-test``                  46 s        62 s
the other eight suites          71 s        88 s
==============================  ==========  ==========

``make test-verilator`` builds the top-level coverage model and runs
``mem_qpsk`` on it, and ``make coverage`` runs the other 14 tests of its set
on that model and writes the report, so the Verilator top-level model, its
13 tests and the coverage report take 2,395 s in the first run and 3,140 s
in the second.

Two later changes take CPU time out of the same work. Each was measured
before and after, side by side on the shared machine:

- The top-level coverage model compiles the files that evaluate the design
  at ``-O1``, as described above. Its 15 tests took 1,490 s of CPU
  time against 3,396 s at ``-O0``, for 118 s more in its build.
- The Verilator models take the runtime objects from ccache, which saved
  89 s on five unit-bench models and is worth about 160 s in ``make
  test-prepare``.

``.ci/run`` was then started once on a clean clone of the tree with the
first two changes, confined to two cores, while the machine's load average
stood between 17 and 27. After 40 minutes the run's main process was ended
from outside while ``make test`` and the coverage steps were running, and the
surviving processes had been moved off the two cores, so that run has no
total and its coverage figures are not used. The steps that had ended took:

========================  ==================
step                      wall, CPU
========================  ==================
``make test-vectors``     331 s, 454 s
``make elab``             45 s, 8 s
``make mutants-equiv``    768 s, 143 s
``make lint``             812 s, 140 s
``make formal``           1,577 s, 500 s
``make mutants``          1,582 s, 1,362 s
========================  ==================

``make test``'s shared builds took 1,356 s of CPU time in that run, and the
build of the coverage model 1,178 s. The mutant step took about three times
its CPU time of the earlier runs. Much of that goes to four of the mutants
that rotated constellations added (M51, M53, M55 and M60), which ran 32 to 36
input-path scenarios each before one caught them. The fourteen coverage tests after
``mem_qpsk`` took 1,189 s of CPU time in ``make coverage-top`` on one core
(``COV_TOP_JOBS=1``), and the suites of ``make test`` were not measured again.

Adding these steps to the suites of the earlier runs, grown by the rotated
tests, the whole run on two cores now needs about 8,800 s of CPU time on a
machine as quiet as in the first run and about 10,900 s on one as loaded as
in this one, so it ends after 73 to 91 minutes at best. The top-level tests
in the simulator (about 2,700 to 3,400 s), the Verilator builds of the unit
benches (about 1,350 s), the mutants (about 1,200 s) and the coverage model's
build (about 1,200 s) take most of it. Run as a process each on one core
(``make test-top TOP_SIM_BATCH=``), the small build's 58 top-level tests took
1,188 s of CPU time, compiles included, and none took more than 80 s
(``hazard_share`` and ``throughput``), so no single test stands out.

The final tree was timed once with ``.ci/run`` on a clean clone, confined to
two cores (``taskset -c 0,1``) with an empty ``HOME``. For its first 45
minutes the other six cores ran layout and simulations at a load average of
up to 33, and after that they were idle. The run passed in 5,074 s
(84.6 minutes), over the CI limit of 80 minutes, and its steps used
9,635 s of CPU time in all. The steps took:

========================  ==================
step                      wall, CPU
========================  ==================
``make test-vectors``     205 s, 363 s
``make elab``             29 s, 6 s
``make mutants-equiv``    589 s, 131 s
``make lint``             614 s, 132 s
``make formal``           1,605 s, 364 s
``make mutants``          1,758 s, 1,132 s
``make test-verilator``   3,155 s, 1,299 s
``make test``             4,727 s, 4,862 s
``make coverage``         4,860 s, 1,346 s
========================  ==================

The mutant step was then cut by two changes. Each was measured
with ``make mutants`` on a clean clone of the tree before and after it, with
the vector sets already made, confined to two cores of the shared machine
(``taskset -c 6,7``, so two mutants at a time), one run after the other.
The figure is the user and system time of the whole step from
``/usr/bin/time``. The machine's load average stood between about 11 and 21.
Every run gave the same verdicts: 47 killed, M30 survived and listed, and 9
proved equivalent.

- The reference vectors of the input-path scenarios are made once for every
  run that reads them (``make inpath-refs``), instead of once for each run in
  each mutant copy. The 43 sets took 50 s of CPU time on one core. ``make
  test-inpath`` with its bench built and ``INPATH_JOBS=1`` took 222 s of CPU
  time before and 161 s after, plus these 50 s, which CI now spends in its
  vector step, and all 43 coverage data files were the same byte for byte.
  ``make sim-inpath`` took 183 s before and 144 s after.
- The runs that failed first under the mutants come first in
  ``INPATH_RUNS``. Before, M51, M55 and M60 passed 32 runs and M53 36 runs
  before the run that killed them, and M15 and M29 passed 26 and 9. After,
  M51, M55 and M60 passed one run, M53 two, M15 three and M29 four, and each
  was killed by the same run as before.

========================================  ===============
``make mutants``                          CPU
========================================  ===============
before both changes                       1,334 s
shared reference vectors                  1,143 s
the failing runs first                    504 s
========================================  ===============

The final RTL of this tree (the later commits change documents and add a
package that no build lists) was
timed again with ``.ci/run`` on a clean clone, confined to two cores
(``taskset -c 0,1``) with an empty ``HOME``. For its first 65 minutes the
other six cores ran the layout of the small build on four cores and the
layouts of four units and the synthesis of the large build on the rest. The
run passed in 6,006 s (100.1 minutes), over the CI limit of 80 minutes, and
its steps used about 11,900 s of CPU time in all (182 minutes of user and
16 minutes of system time). The steps took:

========================  ==================
step                      wall, CPU
========================  ==================
``make test-vectors``     233 s, 463 s
``make elab``             29 s, 5 s
``make lint``             544 s, 117 s
``make mutants-equiv``    555 s, 124 s
``make mutants``          678 s, 475 s
``make formal``           1,222 s, 406 s
``make test-verilator``   3,192 s, 1,598 s
``make test``             5,758 s, 7,333 s
``make coverage``         5,766 s, 1,356 s
========================  ==================

The mutant step took 475 s of CPU time against 1,132 s in the run before,
but ``make test`` took 7,333 s against 4,862 s, so the whole run grew. How
much of that growth is the new top-level tests (``input_rate_onepass`` in
both builds) and how much the load on the other cores was not measured.

The same RTL, with the time and cell deinterleaver's package added, was
timed once more with ``.ci/run`` on a clean clone, confined to cores 0 and 1
(``taskset -c 0,1``) with an empty ``HOME`` and ``CI=true``. Other
simulations and proofs ran on the other six cores, and the machine's load
average, the run's own processes included, stood between about 8 and 10.5.
The run took 2,586 s (43.1 minutes) from its start and 5,001 s of CPU time
(4,619 s user and 382 s system time, from ``/usr/bin/time``). Every step
passed except ``make lint``, which stopped at ``make lint-format`` because
the package was not formatted, so its Verilator and slang runs did not run.
They passed when run alone on the same two cores, where the whole of ``make
-k lint`` took 72 s of CPU time. The steps took:

========================  =====================
step                      wall, CPU
========================  =====================
``make test-vectors``     128 s, 204 s
``make elab``             18 s, 3 s
``make lint``             16 s, 3 s (stopped)
``make mutants-equiv``    331 s, 73 s
``make mutants``          376 s, 247 s
``make formal``           634 s, 195 s
``make test-verilator``   1,410 s, 729 s
``make test``             2,432 s, 2,765 s
``make coverage``         2,455 s, 778 s
========================  =====================

Each step but ``make lint`` took between 38% and 60% of the CPU time that it
took in the 100.1-minute run, ``make test`` the least, so the growth of that
run came mostly from the load on the other cores. The two cores stayed busy
to the end. ``make test`` and the last coverage test ended within 25 s of
each other, so the order of the steps leaves no core idle and only less CPU
time can shorten the run.

The tree with the time and cell deinterleaver's unit, its benches, proofs
and mutants was timed with ``.ci/run`` on a clean clone, confined to cores 0
and 1 (``taskset -c 0,1``) with an empty ``HOME`` and ``CI=true``, while the
other six cores were idle apart from one proof of the same tree that ended
after the first ten minutes. It passed in 4,300 s (71.7 minutes) with
7,608 s of user and 492 s of system time (``/usr/bin/time``). ``make
formal`` ended last. Its proofs run one after another, and ``tdi_order`` and
``tdi_deep`` took 1,586 s and 1,655 s, against 327 s and 944 s alone on a
free core. The steps took:

========================  =====================
step                      wall, CPU
========================  =====================
``make test-vectors``     114 s, 225 s
``make elab``             16 s, 3 s
``make lint``             407 s, 87 s
``make mutants-equiv``    488 s, 110 s
``make mutants``          757 s, 496 s
``make formal``           4,182 s, 2,017 s
``make test-verilator``   1,707 s, 782 s
``make test``             3,686 s, 3,610 s
``make coverage``         3,689 s, 765 s
========================  =====================

``make test`` passed 2,184 tests, and coverage reached 99.5% of lines and
98.9% of branches with every cover point hit.

``make test`` was also timed alone on the same two cores, from an empty build
folder after ``make -j2 test-vectors`` (``taskset -c 0,1 make test``). It
passed all 1,890 tests in 1,233 s with 2,394 s of CPU time. The figures are
those that ``dv/run_tests.sh`` records in ``build/test-logs``:

===========================  ===========  ==============
CPU time                     alone        in ``.ci/run``
===========================  ===========  ==============
``make test-prepare``        577 s        678 s
``test-top-large``           792 s        917 s
``test-top``                 581 s        627 s
``test-inpath``              106 s        125 s
``test-decoder-issue``       88 s         103 s
``test-top-macros-large``    75 s         101 s
``test-top-macros``          57 s         68 s
``test-decoder-hazard``      44 s         54 s
``model-test``               24 s         32 s
the other nine suites        49 s         58 s
===========================  ===========  ==============

The same work takes more CPU time the more the cores are shared, so CPU
figures compare only between runs under the same load. Cores 0 and 1 of this
machine share one physical core. One top-level test (``random_a``, small
build) took 14.0 s of CPU time alone on core 0, 18.6 s while core 1 ran a
second copy, 14.6 s while core 4 ran the second copy, and 20.5 s as one of six
copies on cores 0 and 1. Beside the other steps of ``.ci/run``, where a
dozen processes can wait for the two cores, every suite of ``make test``
took 8% to 35% more CPU time than alone.

Where the time goes was read from these runs. The top-level tests of both
builds in the simulator took 1,713 s in ``.ci/run``, the unit benches'
Verilator builds about 680 s, and the top-level coverage model with its 15
tests and the report 1,507 s, of which its verilation took 108 s. The
model's C++ holds 187 MB, 126 MB of it in files that hold coroutines,
because Verilator inlines every task of the testbench into the initial block
that dispatches the tests. The largest of these coroutines has 356,194
lines. Verilator's ``-fno-inline-funcs`` refuses this testbench, whose tasks
read the variables of ``tb``. The 15 coverage tests also run in the
simulator in ``make test`` (about 120 s of CPU time in the small build,
estimated from the batch's row times), and they stay there, so that every
top-level test runs in both.

Mutants
-------

The mutant table holds deliberate test bugs: one-line faults on lines drawn
once with ``shuf`` across the units by ``dv/mutants/draw.sh``, half of them in
control logic, each with its old text, new text and the test that must catch
it. The table is committed before any mutant runs. A row leaves it only if its
line is gone or it does not build, and later draws only add rows. A unit's
rows join CI once the unit's own tests pass. The line of M25 was rewritten
when the register block's statistics increment was pipelined, so its row
left the table and M31 was drawn in its place (``dv/mutants/draw.sh 1
megrez-replacement``). Rows whose line only moved keep their fault, and the
runner finds the line by its unique text.

The demapper's M38 inverted the test for the first level of its minimum
trees, so that level took the branch of the later levels and read a level 0
that does not exist (``g_level[0].min_q``). Neither simulator builds it, so
its row left the table and M49 was drawn in its place (``dv/mutants/draw.sh
1 megrez-replacement demap``).

Rotated constellations rewrote part of the demapper. Its rounding and
saturation moved into the scaling module (``mgz_demap_scale.sv``), one
instance a bit, under new stage names, so the line of M37 is gone from
``mgz_demap.sv`` and its row left the table. The lines of M05, M22, M36 and
M49 only moved, and their rows carry the new line numbers. Every other row of
the demapper, the cell input and the bit deinterleaver still names its line.

The rows M50 to M61 were drawn from the lines that rotated constellations
added or changed, which ``--since`` takes from ``git diff`` against the
commit before the feature, six in the demapper's four files, four in the
cell input's Q pairing (``mgz_cellin_lane_out.sv``) and two in the bit
deinterleaver's table check:

.. code-block:: sh

   dv/mutants/draw.sh --since 98f7d93 6 megrez-rotated demap
   dv/mutants/draw.sh --since 98f7d93 4 megrez-rotated cellin
   dv/mutants/draw.sh --since 98f7d93 2 megrez-rotated bitdi

Before this draw, beat kinds, table word addresses and ok flags (``kind``,
``addr`` and ``_ok``) were added to the words that mark a line as control
logic. The table check decodes table words by kind and address and keeps its
verdict in an ok flag, and none of its lines held a word of the earlier list,
so both of its rows would have been data. Six of the twelve rows are control
lines. The table was committed before any of them ran.

Every row of these six units was run with
``make mutants MUTANT_UNITS="seq demap regs"`` (63 seconds of wall time, two
mutants at a time) and ``make mutants MUTANT_UNITS="pool bch bitdi"``. After
rotated constellations, every row of the demapper, the cell input and the bit
deinterleaver was run again with ``make mutants MUTANT_UNITS="demap cellin
bitdi" MUTANT_JOBS=2``, which took about ten minutes at a load average of
about 16. It killed 20 mutants and left M52, M58 and M61, which were then
proved equivalent, and the four rows proved before were not run. That run
was on an earlier form of the rotated demapper, which was then split into
its minima module and package. Rows M22, M49,
M51 and M54 moved by one line, M53 to its line in the split file and M55
into the package's sum function (``mgz_demap_pkg.sv``), and ``make mutants
MUTANT_UNITS=demap`` on the final RTL killed all eight demapper rows that it
runs. Every
mutant that survived its bench was proved equivalent, and none of these
units has a waiver.

Once the common FIFO took any depth, the demapper's output queue became an
instance of it and ``mgz_demap_queue.sv`` was deleted. The line of M50 went
with that file, so its row left the table. The BCH decoder's output queue
later became an instance of the common FIFO as well, and ``mgz_bch_fifo.sv``
was deleted. The line of M46 went with it, and its row left the table too.

The length of the cell input's header run then became one constant of
``mgz_cellin_pkg`` (``HEADER_RUN``), which the output stage, the port's run
counter and the bound checker share. The lines of M56 to M59 moved up by one,
their rows carry the new line numbers, and no mutated line changed its text.
``make mutants MUTANT_UNITS=cellin MUTANT_JOBS=2`` on that RTL killed all
eight cell-input rows that it runs, in 77 seconds of wall time, and left M07,
M19 and M58 to their proofs. ``dv/mutants/equiv.sh M58``, whose miter now
reads the package too, proved M58 equivalent again in both tasks.

The rows and columns of class 2 then became two instances of one side module
(``mgz_demap_rotated_side.sv``), and the constants that both modules share
moved into the package. The line of M53 moved into the side module and that
of M55 further down the package, and both rows carry their new lines. ``make
mutants MUTANT_UNITS=demap MUTANT_JOBS=2`` on that RTL killed all seven
demapper rows that it runs, in 6 minutes of wall time. M51, M53, M54 and M55
failed first in the same runs as in the table below, and M22, M36 and M49 in
``qpsk_seq`` seed 1. ``dv/mutants/equiv.sh M52`` proved M52 equivalent again.

The rows M62 to M70 were drawn from the lines that the short-frame
input-rate fix added or changed and from the common FIFO's wrap at its
depth. Each change was drawn against the commit before it and from its own
files:

.. code-block:: sh

   dv/mutants/draw.sh --since ca49cde \
     --files 'rtl/seq/mgz_seq.sv rtl/pool/mgz_pool.sv rtl/pool/mgz_pool_llr.sv' \
     2 megrez-short-frame seq pool
   dv/mutants/draw.sh --since 946b439 --files rtl/demap/mgz_demap.sv \
     4 megrez-short-frame demap
   dv/mutants/draw.sh --since be0916f \
     --files 'rtl/cellin/mgz_cellin.sv rtl/cellin/mgz_cellin_lane_out.sv' \
     2 megrez-short-frame cellin
   dv/mutants/draw.sh --since 7bd44ef --files rtl/bitdi/mgz_bitdi.sv \
     2 megrez-short-frame bitdi
   dv/mutants/draw.sh --since 61c7995 --files rtl/common/mgz_fifo.sv \
     1 megrez-short-frame common

The pool's lines since the first-touch change also hold those of the
decode-queue head register, which came later, so the pool's draw covered
both changes, and its control row (M63) fell on the head register. The
sequencer's new lines hold no control line, so its draw gave one data row.
The demapper's new lines hold one data line, so its draw of four gave two
control rows and one data row. The bit deinterleaver's change is the depth
constant of its chunk queue, from which the script takes no line, so its
draw gave no row. The chunk queue is an instance of the common FIFO, whose
wrap M70 mutates. For the FIFO the script gained a unit for the common
folder, tested by the input-path bench, which is the only unit bench that
holds the FIFO (the demapper's output queue and the chunk queue). Four of the
nine rows are control lines. The table was committed before any of them ran.

``make mutants MUTANT_IDS="M62 M63 M64 M65 M66 M67 M68 M69 M70"
MUTANT_JOBS=2`` killed seven rows and left M62 and M63 (71 s of wall
time). ``MUTANT_IDS`` narrows a run to the rows it names.

M62 makes the sequencer request a pool read on every issue. The decoder
bench has no pool, and its pool model read the group on each request, so
the extra reads changed nothing that the bench compared. The model now also
checks the pool's port rule (``first_touch_port``, see the first-touch run
above) and fails M62 in the large build's first run.

M63 inverts the test of the decode queue's head bypass for a push and a pop
in the same cycle. With one frame in the queue the head then takes a stale
entry, and with several the new frame instead of the next one. No test of
the pool bench had ended a frame in the cycle the queue handed one on
(``make sim-poolout`` counted none in either build). The new test
``back_to_back_ends`` does so, behind one frame and behind several, and the
pool's checker (``a_decode_head``) and the order checker fail M63 there,
followed by records the bench did not expect and the test's watchdog.

With both tests in, ``make mutants MUTANT_UNITS="seq pool demap cellin
common" MUTANT_JOBS=2`` ran every row of those units in 8.3 minutes of wall
time (15.5 minutes of user CPU time). It killed all 33 rows that it runs,
M62 to M70 among them, and left M07, M19, M52 and M58 to their proofs.

======  =============================  =======  ===========================
mutant  fault                          class    verdict
======  =============================  =======  ===========================
M62     first-touch read requested on  data     killed, ``first_touch_port``
        every issue                             (decoder, large build)
M63     head bypass inverted on a      control  killed,
        push and pop in one cycle               ``back_to_back_ends``
M64     chunk write held back for a    data     killed, ``error_records``
        read of another slot only
M65     header or table beat taken     control  killed, ``qam`` seed 6
        behind 21 beats
M66     cells paced as header and      control  killed, ``column_row`` seed
        table beats, headers not                10
M67     cell taken with the queue      data     killed, ``qpsk_lanes_abort``
        full                                    seed 4
M68     port offers a beat only when   control  killed,
        both lanes have one                     ``sat_single_frame``
M69     header run counts down         data     killed, large build
        without a take, and a beat              (``header_run_back_to_back``)
        outside a run starts one
M70     FIFO pointers stay at 0        data     killed, ``qpsk_seq`` seed 1
======  =============================  =======  ===========================

The demapper's port now gives two room flags from flops in place of its
ready, so M65 and M67 moved to the comparisons that load those flags, with
the same faults. After that change ``make mutants MUTANT_UNITS="cellin
demap"`` killed 19 rows and M69 survived, because only a random sequence of
the large build had caught it. The cell input bench's
``both_lanes_with_tables_refused`` (cell flag always set, gap flag 40% of the
time) now kills it in the small build's run (``make mutants
MUTANT_IDS=M69``).

M65 and M69 leave every compared output intact in the runs that caught
them. The demapper's checker fails M65 (a header or table beat taken behind
more than 20 beats), and the cell input's checker fails M69
(``header_run_back_to_back``). M66 refused cells at full pool rate, and M67
pushed into the full output queue, which the FIFO's checker and the
compared beats and chunks caught.

The rows M71 to M78 were drawn from the time deinterleaver's design files,
all of them new since the commit before its package, with its checkers and
package left out:

.. code-block:: sh

   dv/mutants/draw.sh --since 9a31523 \
     --files 'rtl/tdi/mgz_tdi.sv rtl/tdi/mgz_tdi_addr.sv rtl/tdi/mgz_tdi_blocks.sv
              rtl/tdi/mgz_tdi_fecbuf.sv rtl/tdi/mgz_tdi_fill.sv rtl/tdi/mgz_tdi_readout.sv
              rtl/tdi/mgz_tdi_take.sv rtl/tdi/mgz_tdi_turn.sv rtl/tdi/mgz_tdi_write.sv' \
     8 megrez-tdi tdi

Four of the eight rows are control lines. The table was committed before any
of them ran. They are tested by ``make sim-tdi``, the unit bench in the
simulator, large build first. That target took 33 s of wall time and 47 s of
CPU time for both builds, where ``make test-tdi`` takes about 8 minutes of
CPU time, most of it in Verilator's compile, so the rows name the simulator's
target. The model's vectors of the bench take 7 s to write, are made once
before the copies and are copied into each.

``make mutants MUTANT_IDS="M71 M72 M73 M74 M75 M76 M77 M78" MUTANT_JOBS=2``
killed seven rows and left M76, in 4.1 minutes of wall time and 7.0 minutes
of CPU time. M76 sets the fill's any-read flag at reset. The flag is read
only at the end of a record's issue, and the start of every issue clears it,
so no test can see the reset value. ``dv/mutants/equiv.sh M76`` proved it
equivalent by k-induction in 19 s. Its miter holds two copies of
``mgz_tdi_fill``, compares every output in every cycle and asserts that the
copies differ only in that flag and only while no record is being issued.
Both copies start from one state, so the registers that reset leaves alone
are alike in both. The same miter fails on M72, which is not equivalent.
With M76 among the proved rows, the same command killed all seven rows that
it runs, in 3.9 minutes of wall time and 7.1 minutes of CPU time at a load
average of about 5. M74 and M78 took most of it (103 s and 159 s of wall
time), because the bench runs every test of the large build after the first
one fails, and under M78 its tests ran up to 14 times the cycles they take
without it (151 s for the large build alone, rerun by hand).

======  =============================  =======  ===========================
mutant  fault                          class    verdict
======  =============================  =======  ===========================
M71     a failed copy marks every      control  killed, ``copy_error``
        slot but its own as failed              (offers with ``CELL_READ``)
M72     beats outside the kept range   control  killed, ``nfec_edges``
        written as well
M73     a copy job's last beat one     control  killed, ``single`` (a short
        past the band                           write, ``CELL_READ`` offer)
M74     the last FEC block of a TI     control  killed, ``single``
        block marked at every block
        but the last
M75     block event raised by reset    data     killed, ``single`` (checker
                                                ``ports_idle_in_reset``, two
                                                block events)
M76     fill's any-read flag set by    data     proved equivalent
        reset
M77     LPDDR write beat counter       data     killed, ``single``
        counts down
M78     read-out's held-cell count     data     killed, ``single``
        moves only when the issue and
        the pop agree
======  =============================  =======  ===========================

==================  ====  ======  =================  ======  =================
unit                rows  killed  proved equivalent  waived  test
==================  ====  ======  =================  ======  =================
sequencer           5     5       none               none    ``sim-decoder``
demapper            11    10      M52                none    ``sim-inpath``
cell input          13    10      M07, M19, M58      none    ``sim-cellin``
register block      5     5       none               none    ``sim-regs``
pool                7     7       none               none    ``sim-poolout``
BCH decoder         4     2       M21, M26           none    ``sim-bch``
bit deinterleaver   7     4       M47, M48, M61      none    ``sim-inpath``
common FIFO         1     1       none               none    ``sim-inpath``
time deinterleaver  8     7       M76                none    ``sim-tdi``
==================  ====  ======  =================  ======  =================

The rows of rotated constellations and the run that first failed in each
test are below. The input-path bench runs its scenarios in the order of
``INPATH_RUNS`` and stops at the first failing run. The runs that failed first
under the table's mutants (``qpsk_seq`` 1, ``rot_short`` 45, ``rot_lanes``
49, ``colrow_setup_close`` 33 and ``table_refused`` 40) come first. The
verdicts below were first taken with the rotated runs last, and a run of
every mutant in the present order failed each row in the same run. The
cell-input bench runs its large build first.

======  =============================  =======  ===========================
mutant  fault                          class    verdict
======  =============================  =======  ===========================
M51     class 2 cell flag on non-cell  control  killed, ``rot_short`` seed 45
        beats
M52     scaling weight loaded while    control  proved equivalent
        valid or the bit is in use
M53     own-term ones of the lower     data     killed, ``rot_lanes`` seed 49
        slots one less
M54     rotated class flag inverted    data     killed, ``qpsk_seq`` seed 1
M55     constant multiples take a      data     killed, ``rot_short`` seed 45
        negative power wherever the
        rest is not 3 (mod 4)
M56     Q pairing flushes whenever     control  killed,
        the FIFO has room                       ``sat_single_frame``
M57     lane beat taken when offered   control  killed,
        or when ready                           ``sat_single_frame``
M58     rotated flag set by reset      data     proved equivalent
M59     rotated flag taken from every  data     killed,
        table word but word 0                   ``mem_descriptor_frames``
M60     basis word 4 taken from any    control  killed, ``rot_short`` seed 45
        beat but a table word
M61     BITS 8 limit cast to 11 bits   data     proved equivalent
======  =============================  =======  ===========================

M53 changes the constant that completes a negation in the class 2 metric,
so every metric of the lower slots is off by 2. Only the run of
``rot_lanes`` with seed 49 caught it, with 34 LLRs and chunks one step off,
after the other rotated runs before it had passed. A rerun of that run on a
copy with the mutant confirmed the failure.

The sequencer's M33, M34 and M35 and the register block's M42 stop frames or
accesses from completing, and the bench's cycle watchdog fails them. The
others fail on outputs that differ from the expected values of their bench
(decoded frames and their reports, demapper beats, and register and
descriptor reads and responses).

A mutant that no test can catch is proved equivalent instead. ``make
mutants-equiv`` puts the mutated copy of the unit beside the original in one
miter, resets both together, leaves every input free and proves with
SymbiYosys, unbounded, that their outputs agree in every cycle, data fields
counted only with their valid. Storage without reset starts with the same
contents in both copies. ``make mutants`` does not run the rows that this
proof covers (``MUTANTS_EQUIVALENT`` in the Makefile) against their bench,
since they can only survive it, and counts them as proved equivalent.

The miters of the BCH unit cut out the blocks that the mutated line does not
touch. A cut block's outputs are one free signal shared by both copies, and the
miter asserts that both copies drive the block's inputs alike, so the proof
holds for every behaviour of the block. The key-equation stage reads its
syndromes, t and frame size only with its load (``mgz_bch_bm.sv``), and a list
RAM its write address and data only with its write enable, so those inputs are
compared only then. Neither reading is proved. The search miter compares the
fail flag only with the done pulse, and a third proof (``fail_read``) puts two
copies of ``mgz_bch`` in the same miter, whose fail flags agree only with done,
and shows that their outputs still agree. The
k-induction proofs carry helper invariants, also asserted, which state that
the copies differ only in the mutated register and only in the states where
it is not read.

The miter of the bit deinterleaver's parity row store (``mgz_bitdi_rows``)
cuts out its wait queue and both banks in the same way, each RAM taking its
write address and data only with its write enable. It assumes that the row
store is flushed again only after a clear or a beat. The parity unit drives
it so, because it flushes once per closed frame and every frame starts with a
clear, and the row store's bound checker asserts the same in every
simulation. That reading of the parity unit is not proved. Without the
assumption M47 is not equivalent, since a second flush writes the staged word
twice, and a bounded run of the miter without it finds such a trace.

The miter of the column-row unit (``mgz_bitdi_colrow``) is built by Yosys's
``miter`` command from the two copies instead of a written module. The
geometry check and the boundary store are cut out (``expose -evert``), their
outputs becoming inputs shared by both copies and their inputs outputs that
the miter compares. Every register of both copies then becomes a shared input
and its next value a compared output (``expose -evert-dff``), so the proof
shows that from any state the copies share, and for any input, they give the
same outputs and the same next state, which makes them agree in every cycle.
With the state shared, both copies' logic is identical apart from the mutated
line, and Yosys merges it before the solver runs. The copies are read with
their asynchronous resets made synchronous, in both alike, because Yosys turns
only registers without an asynchronous reset into inputs. The reset values are
the same text in both copies and lie outside the mutated line, so this does
not hide a difference.

The demapper's scaling module (``mgz_demap_scale``) has no reset. It reads
each stage's inputs with the demapper's valid flags, which form a shift
register, and the use flag of its bit at two stages, which the demapper
takes from each beat's own stage configuration. The miter of M52 drives both
copies in the same way, from a shift register of free valid flags and a use
flag that travels with its beat, and leaves the metrics, weight and shift
free. Its helper invariants state that a stage of the copies may differ only
while the beat in it leaves the bit unused. That the demapper drives the
module so is read off ``mgz_demap.sv`` and not proved. The proof covers the
wide instances (34-bit metrics) and the narrow ones (18 bits).

The miter of M58 holds two copies of the cell input's output stage
(``mgz_cellin_lane_out``). The mutant sets the rotated flag at reset, and the
first beat that the lane hands on after a reset clears it unless that beat is
a cell. The miter assumes that the lane sends no cell during a reset, or after
it before a beat of another kind, which is the lanes' order of beats. The copy
that is not mutated would pass such a cell straight on to the demapper port,
where the cell input's bound checker fails it (``lane_beats_in_order``) in
every simulation, but the lanes' order itself is not proved. Without the
assumption a bounded run of the miter finds a trace whose outputs differ.

The miter of M61 is built as that of the column-row unit, from the whole bit
deinterleaver (``mgz_bitdi``) with its planner, natural-order path,
column-row and parity units and output queue cut out (``read_slang
--blackboxed-module``), so the proof covers one cycle of its own logic from
any common state. The mutant casts the largest basis reach of 256-QAM
(``2047 / 15``, that is 136) to 11 bits instead of 13, and 136 fits in both.

Each new miter was also run on a mutant that is not equivalent (M56 for the
output stage, a changed rounding and an inverted weight enable for the
scaling module, and a reach of ``2047 / 14`` for the bit deinterleaver), and
none of those proofs passed.

======  ======================  ==================  ===========  ==============
mutant  miter                   cut blocks          engine       builds
======  ======================  ==================  ===========  ==============
M07     satellite lane          none                k-induction  two streams
M19     satellite lane          none                k-induction  two streams
M21     ``mgz_bch``             syndromes, key      k-induction  large, small
                                equation, search,
                                correction, lists
M26     ``mgz_bch_search``      both Chien blocks   k-induction  large, small
M47     parity row store        wait queue, both    k-induction  12 and 1 LLRs
                                banks                            a beat
M48     column-row unit         geometry check,     one cycle    one for both
                                boundary store      from shared
                                                    state
M52     scaling module          none                k-induction  wide and
                                                                 narrow bits
M58     cell input output       none                k-induction  memory and
        stage                                                    satellite lane
M61     bit deinterleaver       planner, natural    one cycle    one for both
                                path, column-row    from shared
                                and parity units,   state
                                output queue
M76     time deinterleaver      none                k-induction  one for both
        fill
======  ======================  ==================  ===========  ==============

Every proof has a limit of 300 seconds in its ``.sby`` file, and a proof that
reaches it fails. On the shared 8-core machine at a load average of about
45, ``make mutants-equiv`` took 90 seconds in all, 23 of them CPU time, and
its slowest proof (M26 in the large build) 34 seconds. At a load average of
about 20 the whole run, ``fail_read`` included, took 24 seconds. With M47 and
M48 added, the whole run took 123 seconds at a load average of about 20, the
slowest proofs being M26 in the large build (30 seconds) and M48 (25 seconds).
With M52, M58 and M61 added, it took 124 seconds at a load average of about
14, the slowest proof being M26 in the large build (26 seconds).
With M76 added, it took 69 seconds (68 of them CPU time) at a load average
of about 4, M76 taking 12 seconds and M26 in the large build 11.

Cover points
------------

The test plan's cover points are counted by Verilator in the coverage run.
The record points are bins of covergroups in the scoreboard, sampled on the
status words of every record taken from an output ring, ``cp_rotated`` only
on records whose table set has CLASS 2 in the case's table files. The port
points are cover properties of ``tb_cover`` on the ports of ``mgz_top``, and
the pool points are cover properties of the pool's order checker.

=======================  ===========================================================
cover point              case
=======================  ===========================================================
``cp_lane``              records of memory frames and of satellite frames
``cp_size``              records of normal and of short frames
``cp_bypass``            decoded records and bypass records
``cp_stop``              each stop reason: converged, cap, budget and none
``cp_bch``               no BCH correction, corrections, and a BCH failure
``cp_error``             each frame error code, none included
``cp_rotated``           records of rotated frames (CLASS 2): decoded, TABLE,
                         CELL_READ and CELL_COUNT
``c_lanes_together``     a memory read beat taken while the satellite port takes cells
``c_write_stall``        output writes held for 2,000 core cycles while the
                         satellite port keeps sending
``c_read_error``         an error response on a memory read
``c_write_error``        an error response on a record write
``c_reg_refused``        a register write refused with SLVERR
``c_reg_decerr``         a register access answered with DECERR
``c_irq_stream``         a stream interrupt raised
``c_irq_error``          the error interrupt raised
``c_core_reset_busy``    a core reset while memory reads are outstanding
``c_sat_reset_busy``     a satellite reset while a cell is presented
``c_short_grant``        a short frame placed in quarter 1 to 3 of a slot
``c_decode_behind``      a frame taken by the decoder while another waits behind it
``c_abort_regrant``      a subslot granted again after its frame was dropped
``c_pop``                a finished frame taken by the output unit
``c_free``               a subslot freed after its record was written
``c_free_regrant``       a subslot freed by the output unit and granted again
=======================  ===========================================================

Time deinterleaver cover points
-------------------------------

The time and cell deinterleaver's points are counted in its own bench
(``make test-tdi``), since it is in neither build. The ``cp_tdi`` points are
bins of covergroups in the bench, sampled on the TI block record that the
take hands on and on the error events of ``tdi_regs_evt``. The ``c_tdi``
points are cover properties of the bench on the unit's control and read-out,
and the others are cover properties of the unit's order checker.

================================  ==========================================================
cover point                       case
================================  ==========================================================
``cp_tdi_tile``                   TI blocks taken with tiles of 16, 8 and 4 rows
``cp_tdi_refusal``                each refusal cause at the take: CODE_INVALID,
                                  TABLE and CELL_COUNT
``cp_tdi_error``                  each error event: the three refusal causes,
                                  CELL_READ, DDR_WRITE and DDR_READ
``c_admit_skip``                  a P candidate of N_cells or more skipped at ADMIT
``c_admit_second_block``          a later FEC block of a TI block admitted
``c_tdi_withdraw_filling``        an offer withdrawn while the other FEC buffer fills
``c_tdi_withdraw_full``           an offer withdrawn while the other FEC buffer is full
``c_tdi_withdraw_in_setup``       a withdrawal that drops a fill still being set up
``c_withdraw_with_next_filled``   a withdrawal while both FEC buffers hold its stream
``c_leave_refused``               an error frame of a refused or failed TI block leaves
``c_leave_read_error``            a FEC block whose fill failed with DDR_READ leaves
``c_return``                      an offer returned by the lane (TDI_RETURN)
``c_two_streams_held``            TI buffers held by the first and the last stream at once
``c_tdi_skid_full``               an address held back because the skid buffer is full
================================  ==========================================================

Coverage
--------

``make coverage`` runs the unit benches again on their coverage builds
from ``make test`` (in CI it takes the data and verdicts of ``make test``'s
own runs instead) and the top-level tests below on the Verilator build of
the small top from ``make test-verilator``, merges the data with
``verilator_coverage`` and writes ``build/coverage/report.txt``. The unit
benches cannot reach the record, error, reset and interrupt cover points, so
the top-level set reaches each of them, judged by the records and responses
of each test: ``mem_qpsk``, ``bypass``, ``error_irq``, ``frame_errors``,
``modes_budget``, ``stats``, ``axi_errors``, ``out_backpressure``,
``regs_access``, ``reset_core_traffic``, ``reset_core_reads`` and
``reset_sat_traffic``, with ``sat_drop_unmapped``, whose satellite frame reaches an invalid
code-slot header through a valid MODCOD map entry, where the UNMAPPED frame
of ``stats`` has no map entry. ``rotated_count`` (decoded, CELL_COUNT and
CELL_READ records) and ``rotated_sat`` (TABLE records) reach the four bins of
``cp_rotated``. Both run short frames only, and each test of the set adds its
run to the coverage step's CPU time on the two cores of CI. A top-level test's data and verdict are kept until
the build or the vectors change, so the ``mem_qpsk`` run of ``make
test-verilator`` serves both targets. The report gives the lines and branches hit in
each RTL folder and in total against the target of 90%, every exclusion with
its reason, every cover point of the table above with its count, and the
result of each run. Points in the testbench are not counted. Exclusions and
their reasons are kept in ``dv/coverage/exclusions.txt``, which the report
reads. A line is hit when any block that contains it ran, and a branch is
one arm of an ``if`` or a ``case`` item. The report also lists the figures of
the files named in ``COV_FILES`` one by one, with every line and branch of
them that no run hit.

Before rotated constellations, the figures below came from the data of the
``make coverage`` step of the two-core run of ``.ci/run`` described above,
which judged 854 unit-bench
checks from ``make test`` and took the 13 top-level tests of the set
(``mem_qpsk`` from ``make test-verilator``, 12 run by coverage), all
passing. The figures are the report that ``make coverage-report`` writes
from that data with the current exclusions, and the eight-core run and the
second two-core run, with the same checks and tests, gave the same figures.
Every cover point of the table above was hit (``cp_error.cell_count`` and
``cp_error.code_invalid`` 3 times each by ``frame_errors``, and
``c_core_reset_busy`` once by ``reset_core_reads``). The bound checkers and
the macro simulation models are excluded whole, and so are the functions
that are evaluated only at elaboration, for constant tables of the BCH
decoder and the bit deinterleaver, with the reasons in
``dv/coverage/exclusions.txt``.

========  ==================  ==================
folder    lines               branches
========  ==================  ==================
bch       392/394 99.5%       140/140 100.0%
bitdi     1251/1259 99.4%     396/400 99.0%
cellin    768/780 98.5%       243/250 97.2%
common    100/100 100.0%      52/52 100.0%
demap     189/189 100.0%      74/74 100.0%
ldpc      300/300 100.0%      94/94 100.0%
out       239/239 100.0%      79/80 98.8%
pool      373/373 100.0%      166/166 100.0%
regs      524/524 100.0%      112/112 100.0%
seq       457/461 99.1%       134/136 98.5%
total     4593/4619 99.4%     1490/1504 99.1%
========  ==================  ==================

The lines and branches left unhit were not examined one by one for whether
any input can reach them.

After rotated constellations, ``make coverage`` was run once on its own,
not in ``.ci/run``, with at most two jobs (``TEST_JOBS=1 INPATH_JOBS=2
COV_TOP_JOBS=2``) on the shared 8-core machine at a load average of 11 to 25.
It judged 876 unit-bench checks and the 15 top-level tests of the set, all
passing, took 3,700 seconds of wall time and passed. Every cover point of the
table above was hit, ``cp_rotated`` with 8 decoded, 2 TABLE, 1 CELL_READ and
3 CELL_COUNT records. On its Verilator model ``rotated_count`` ran for 88
seconds and ``rotated_sat`` for 119, against 1,852 seconds for the other 13
tests together.

========  ==================  ==================
folder    lines               branches
========  ==================  ==================
bch       392/394 99.5%       140/140 100.0%
bitdi     1275/1283 99.4%     400/404 99.0%
cellin    809/821 98.5%       251/258 97.3%
common    100/100 100.0%      52/52 100.0%
demap     661/678 97.5%       172/178 96.6%
ldpc      300/300 100.0%      94/94 100.0%
out       239/239 100.0%      79/80 98.8%
pool      373/373 100.0%      166/166 100.0%
regs      524/524 100.0%      112/112 100.0%
seq       457/461 99.1%       134/136 98.5%
total     5130/5173 99.2%     1600/1620 98.8%
========  ==================  ==================

The report lists the files of rotated constellations one by one
(``COV_FILES``). The unit benches alone, ``make test-inpath`` and ``make
test-cellin`` merged, give the same figures for them:

===================================  ==================  ==================
file                                 lines               branches
===================================  ==================  ==================
``demap/mgz_demap.sv``               156/156 100.0%      64/64 100.0%
``demap/mgz_demap_rotated.sv``       84/90 93.3%         24/28 85.7%
``demap/mgz_demap_rotated_side.sv``  213/213 100.0%      26/26 100.0%
``demap/mgz_demap_scale.sv``         63/63 100.0%        28/28 100.0%
``common/mgz_fifo.sv``               24/24 100.0%        20/20 100.0%
``cellin/mgz_cellin_lane_out.sv``    108/108 100.0%      38/38 100.0%
``bitdi/mgz_bitdi.sv``               194/194 100.0%      54/54 100.0%
===================================  ==================  ==================

Every line and branch of ``mgz_demap_rotated.sv`` that these runs left unhit
lies in a function arm that ends in a ``return``: the first two arms of
``half_code`` and the upper arms of ``half_product``, ``scaled_term`` and
``weigh_piece``. These arms run, since each function's body is counted more
often than its other arm, by the calls that took the early one. Verilator
5.052 counts no arm whose body ends in a ``return`` inside a function, and a
small test module showed a count of 0 for such an arm that ran. They stay in
the figures, since they are not unreachable. The folder figures were taken on
an earlier form of the rotated demapper, before its minimum trees and sum
functions moved into ``mgz_demap_minima.sv`` and ``mgz_demap_pkg.sv``. An
uncalled function of that form was excluded then, and the final form has no
such function, so the exclusion was taken out again. The figures of the final
RTL are those of the final CI run, where it finished. The rows of
``mgz_demap_rotated.sv``, ``mgz_demap_rotated_side.sv`` and ``mgz_fifo.sv``
were taken from ``make test-inpath`` alone, after the demapper's output queue
became an instance of the common FIFO and the rows and columns of class 2 two
instances of the side module. The row of ``mgz_fifo.sv`` counts both of the
FIFO's instances.

The time and cell deinterleaver is in neither build, so only its own benches
reach it. ``make coverage`` runs ``make test-tdi`` and ``make test-tdi-addr``
with the other unit benches and lists the unit's design files one by one
(``COV_TDI_FILES``). The unit top ``mgz_tdi.sv`` is wiring only and the
package has no statements, so neither holds a point and neither is listed.
``make coverage-tdi`` runs the two suites alone, merges their four data files
(``tb_tdi`` with STREAMS 8 and 2, and the benches of the address generator
and of the read-out) and writes ``build/coverage/tdi/report.txt`` with the
unit's figures, its files and the cover points of its own table. It fails as
``make coverage`` does, when a run fails, a figure of the unit is below 90% or
a point of its table is not hit, unless :doc:`known_issues` lists it. The
default arm of the offer state in ``mgz_tdi_blocks.sv`` is excluded, since no
transition or reset writes the three unused codes of that 3-bit register.

The figures below are those of ``make coverage-tdi`` on the unit's RTL
before its short-copy check, whose 52 tests of ``make test-tdi`` and 216
checks of ``make test-tdi-addr`` all passed. Every point of the unit's cover
point table was hit. The unit had 1,160 of 1,165 lines (99.6%) and 432 of 438
branches (98.6%). With the short-copy check and the bench's 30 further tests
(82 then, without ``release_cycle``) it had 1,167 of 1,172 lines (99.6%) and
434 of 440 branches (98.6%), every new line and branch covered.

===================================  ==================  ==================
file                                 lines               branches
===================================  ==================  ==================
``tdi/mgz_tdi_addr.sv``              122/122 100.0%      34/34 100.0%
``tdi/mgz_tdi_blocks.sv``            263/266 98.9%       106/110 96.4%
``tdi/mgz_tdi_fecbuf.sv``            12/12 100.0%        8/8 100.0%
``tdi/mgz_tdi_fill.sv``              201/201 100.0%      66/66 100.0%
``tdi/mgz_tdi_readout.sv``           28/28 100.0%        14/14 100.0%
``tdi/mgz_tdi_take.sv``              135/135 100.0%      50/50 100.0%
``tdi/mgz_tdi_turn.sv``              243/243 100.0%      78/78 100.0%
``tdi/mgz_tdi_write.sv``             113/113 100.0%      50/50 100.0%
===================================  ==================  ==================

Before the cases ``bits_other``, ``write_error_last`` and
``withdraw_setup_0`` to ``withdraw_setup_2`` were added, the same merge of
the two suites gave 40 of 48 branches (83.3%) in ``mgz_tdi_take.sv`` (on the
RTL before its last changes), since
no TI block had BITS 3, 5 or 10, or 9 or 12 in a normal frame. It also left
the write's DDR_WRITE at the last response, met by ``write_error_last``, and
a fill dropped during its set-up in ``mgz_tdi_fill.sv``, met by the
``withdraw_setup`` cases. The new cases add about 103,000 cycles to each of
the two runs of ``tb_tdi``, against about 4.3 million before, and the two
runs took 225 and 165 seconds of CPU time.

Two cases in ``mgz_tdi_blocks.sv`` are still not reached. An offer ended by
``cellin_tdi_offer_done`` in the cycle of its ``cellin_tdi_offer_take`` (lines
575 and 576) is allowed by :doc:`tdi`, but the bench's lane ends every lock
one cycle or more after taking it, so that case is untested. A withdrawal
that drops a fill job still waiting for the fill unit (lines 452 to 454)
needs the fill unit busy with another set-up, or its read records full, in
the cycle of the withdrawal. While an offer is open its own buffer is full,
and no stimulus was found that keeps the fill unit busy then. Neither was
shown to be unreachable, so both stay in the figures.

The run fails when a bench or a test fails and is not listed in
:doc:`known_issues`, when a figure is below its target or a cover point is
not hit and neither is listed there (as ``coverage lines``, ``coverage
branches`` or ``coverage <point>``), and when the data, the exclusions or the
cover point table cannot be read.

Formal proofs
-------------

``make formal`` runs SymbiYosys at small sizes and prints a line a proof,
saying whether it is complete or bounded and at which depth. Anything but a
pass from the solver, a time-out included, fails the run.

The rotator's four-word shift at 12 lanes (a group of 12 values in four words
of 3) is proved equal to a plain rotation of the whole group for every shift
and quarter, by k-induction. The word and the rotation amount come from the
decoder's own issue decode, ``mgz_ldpc_issue_decode``, which the core and the
proof share. The statement is made in two parts. The first is that lane ``l``
of quarter ``w`` reads row ``(4l + w + s) mod 12`` of the group, with an
amount below the lane count (``a_issue_row`` in the harness), which
``a_issue_decode`` in the core's checker states in simulation at the full
group of 360. The second is that the rotator's output equals a plain rotation
of that word by the issued amount, delayed through a reference pipeline with
the rotator's valid and flush rules (``a_rotate_valid`` and ``a_rotate_equal``
in ``mgz_ldpc_rotate_chk``). The same checker is bound to every rotator in
simulation and instantiated by the harness. With ``FORMAL`` defined, as the
proof compiles it, each of its properties is one clocked expression and the
bind is left out.

The sequencer, elaborated with four column groups in an abstract write-back
environment of 16 entries (every issue gets one write notice in issue order,
at any time after its layer has issued, and a squash drops the rest), never
issues a circulant on a group with a write still in the pipeline, neither
within a frame nor across a frame switch, and a group's later quarters and
repeats follow their run without a gap. A frame behind the front one has at
most its last iteration pending (``a_back_no_speculation``), which is why the
sequencer has no restart of a frame behind a converged one. These proofs are
bounded, at 15 cycles in the large build and 18 in the small one.

Three attempts at a complete proof failed. ``abc pdr`` on the harness timed
out after 15 minutes. With the helper invariants of the harness (the ``i_*``
assertions, which tie the sequencer's counters, window and fetch to the
environment), k-induction at depth 10 failed its induction step on
``a_back_no_speculation``, whose argument rests on whole iterations: every
iteration reads the group of the previous iteration's last write, so the
stop decision never comes before the previous result. The third attempt
states that argument as further helper invariants, which the tasks
``large_induct`` and ``small_induct`` of ``hazard.sby`` elaborate with the
parameter ``ITERATION_HELPERS`` set. Each write in the environment carries a
tag of its frame. For each frame, the iterations started and not yet
reported equal its iteration ends still in the write-back pipeline, plus one
for the front frame's open iteration (``i_front_ends`` and ``i_back_ends``).
At most one iteration end of the front frame is issued or queued, and an
older one is then already landing or reported (``i_ends_order``). While that
end is queued, the open iteration has not issued its group, the entry that
closed the previous iteration is still in the window or not yet fetched
(``i_mark_waiting``), and the open iteration does not end (``i_ends_wait``).
The rest describe the fetch and the window: requests follow the list in
order pass after pass, each entry's descriptor is the store's entry at its
list position, layers follow one another with consecutive sequence numbers,
the entries of a frame fetched ahead follow those of the front frame, and
the passes requested for the front frame are either issued or still have
their last descriptor in the fetch or the window (``i_front_passes``). All of
them hold in the base case to depth 10 in both builds. The induction step
still fails, in both tasks on ``i_front_passes``. Before the sequencer took a
run as whole once its layer's LAST_IN_LAYER circulant had issued, they stopped
on ``a_env_room`` (no issue meets a full environment), which needs a bound on
each group's writes in flight that has not been written. In the small build
that bound is above the environment's 16 entries (see the known issues). Run
with ``sby -f dv/formal/hazard/hazard.sby`` and the task name (no make
target runs them), the tasks took 143 s of wall time and 136 s of CPU time (large) and 90 s and
93 s (small), confined to six cores of the shared machine beside one other
proof. These invariants
look inside the sequencer and depend on the environment's tags, so they are
harness-only and do not run in simulation. ``make formal`` leaves them out,
because they raised the wall time of the bounded tasks from 30 s and 69 s,
run one at a time, to 391 s and 533 s, run side by side.

The bound covers the cases that the properties name because every one of them
occurs within it, as the reach checks show: a frame that waits on the
previous frame's write (``c_frame_wait``, at 11 and 17 cycles), a frame taken
with its descriptors fetched ahead (``c_ahead``), a repeat (``c_repeat``), a
squash with writes in flight (``c_squash``), a stopped frame behind the
front one with its last iteration pending (``c_back_pending``, at 9 and 12
cycles) and an entry issued after its layer's LAST_IN_LAYER circulant with
nothing fetched behind it (``c_strand``, at 10 and 16 cycles). In every
trace a first occurrence that waits for the rest of its run has a descriptor
on its way (``a_wait_fed`` in the checker, ``i_wait_fed`` in the harness):
the fetch is still walking, a read is in flight, or the fetch stopped at a
table error of the frame fetched ahead, which ends that frame. A longer frame repeats these patterns with more iterations, which
the bound does not reach. The same properties run as concurrent assertions in
the decoder's bound checkers in every simulation.

The pool is proved at two streams and three slots (twelve subslots) with its
LLR and hard-decision stores replaced by empty shells, since they hold data
only. The harness drives every input within the rules of the neighbouring
units: requests and chunks stay put until taken, a stream's frames end in the
order they were granted, the decoder reports only frames it holds, the BCH
unit holds at most three frames and answers in order, and the output unit
pops only a shown head and frees only a frame it popped. Frame fields other
than stream, lane, size and a 4-bit index are held at zero, and flush, pause
and bypass stay off. The properties sit in ``mgz_pool_order_chk``, which sees the
pool's ports only. The proofs read each property as one clocked expression,
and every simulation runs the same property as an implication: the pool's
bound checker ``mgz_pool_chk``, which ``rtl/sim_checkers.f`` loads into the
top-level testbench and the pool bench loads too, instantiates the order
checker.

==================  ==========================================================
property            statement
==================  ==========================================================
``a_alloc_answer``  every accepted slot request is answered in the next cycle
``a_grant_range``   a granted subslot lies in the pool
``a_grant_free``    a granted subslot holds no frame (no subslot is allocated
                    twice)
``a_grant_shape``   a normal frame gets quarter 0 of a wholly free slot, a short
                    frame no quarter of a slot that holds a normal frame
``a_decode_order``  the decoder gets the frame whose last chunk was written
                    first, among frames that ended without error
``a_bch_order``     the BCH unit gets decoded frames in the order the decoder
                    took them
``a_out_ready``     the head shown to the output unit is a finished frame
``a_out_order``     a frame popped by the output unit is the oldest frame of its
                    stream still held, so nothing is lost, duplicated or passed
``a_*_frame``       stream, index and size reach the decoder, the BCH unit and
                    the output unit as they were admitted
==================  ==========================================================

The answer proof (``pool_answer``) is complete: k-induction at depth 3 proves
``a_alloc_answer`` and ``a_grant_range`` for every trace. The other proofs are
bounded and check their own group of properties, so the solver sees a smaller
cone. The ownership proof also drops the rule that a stream's frames end in
order, which only widens what it covers.

The harness also holds helper invariants for an induction, the ``i_*``
assertions of ``mgz_pool_formal.sv``. They look inside the pool by
hierarchical reference, so they stay in the harness and do not run in
simulation. They state that:

- the pool's state of every subslot is one that the checker's record allows
  (a free subslot is free or has a grant answer on its way, an ended one has
  its end chunk in the chunk queue or waits in the decode queue, a decoding or
  decoded one waits in the order queue at or after the BCH pointer, one in the
  BCH unit lies before that pointer and in the BCH unit's list, and a
  corrected one lies before it or in its stream's done list), and the pool
  holds the recorded stream, size and index of every frame
- every valid entry of the decode and order queues names a subslot of the
  pool, no subslot twice, each queue's count equals the number of its members,
  and the pointers lie the counts apart
- each stream's done list matches a copy that the harness keeps, which fixes
  its head, its tail and every link, and no subslot stands in two places
- a normal frame holds quarter 0 of its slot alone, and short frames the
  other quarters
- in the order proofs, the checker's order of ends, decodes and admissions
  agrees with the order in which the frames stand in the pool's queues, any
  two frames still held have exactly one admission order, and no subslot is
  older than itself

The checker keeps the order of ends, decodes and admissions as one bit for
each ordered pair of subslots (three matrices of 24 by 24 bits in the large
build and 12 by 12 in the small one). A subslot that ends, is taken by the
decoder or is granted becomes younger than every other subslot of that
matrix, so the order of two waiting frames holds however many events pass
between them. A sequence number modulo 2^n was not used, because no width
follows from the pool's limits. A finished frame waits in its stream's done
queue for as long as the output ring stays full, and meanwhile the stream's
satellite frames can be admitted and dropped, each taking a number and
leaving no entry behind. The order proofs therefore carry no rule on the age
of a waiting frame.

The pool bench's test ``long_wait`` (``make test-poolout``, both builds)
makes such a wait. A short satellite frame of the last stream finishes while
the stream's output ring is full. The stream's quota is one slot, and 42 more
of its satellite frames are then admitted, while its normal frames and the
short frames that find its slot full are refused and spend their index. The
17th and the last of the 42 are good frames, and the other 40 are aborted. No
record may be written during the wait, and once the ring opens the three
records must leave in admission order, each compared with the bench's own
copy. A copy of the checker with admission numbers modulo 32 fails the test
at ``a_out_order`` in both builds: the first frame is then 43 admissions old
and the second 26, so the wrapped number puts the second ahead. A copy of the
pool in which a frame joining a done list that holds one frame takes its
head fails it at the same assertion. The test runs about 1,900 cycles in
either build.

The ownership and order proofs stay bounded, because the induction with these
invariants did not finish. Earlier attempts without them, ``abc pdr`` and
k-induction at depth 14, each stopped at a 15-minute limit. Every
counterexample of the induction step was read from its trace and answered by a
stronger invariant: the skip flag of a filling subslot, the answer register
and its subslot, the quarters of a slot that holds a normal frame, an output
pop that names a subslot outside the done list, and a done list that closes on
itself, which the harness's copy of the lists rules out. The counts of the
queue members were added so that the solver needs no pigeonhole argument when
a queue is full. With the full set, the step at depth 1 of the ownership proof
(task ``grant_step`` of ``pool.sby``, smtbmc with Bitwuzla) was stopped after
16 minutes on two cores of the shared machine without an answer. Yices, and
Bitwuzla on bit-vector state, were stopped after 3 and 4 minutes, and
``abc pdr`` on the same set after 10 minutes, at frame 8 without converging.
The step of the order proofs (task ``order_step``, with every property and
invariant, Bitwuzla) was stopped after 20 minutes on one core without an
answer. Without the invariant that no subslot is older than itself, it
failed within a minute on ``a_bch_order``, from a state that reset cannot
reach. Neither task is run by ``make formal``. Instead ``pool_invariants``
checks every invariant and property together, bounded at depth 8.

A bounded proof covers every trace up to its depth. The reach check shows the
step at which each case first occurs, and every bound includes the cases its
properties name, with at least one step to spare:

=================  =====  ===========================================  ==================
proof              depth  case it must contain                         first reached
=================  =====  ===========================================  ==================
``pool_grant``     14     a subslot freed by the output unit and        step 13
                          granted again (``c_free_regrant``)
``pool_decode``    10     a frame taken while another ended frame       step 7
                          waits (``c_decode_behind``)
``pool_bch``       11     a frame taken by the BCH unit while another   step 9
                          is still in the decoder (``c_bch_behind``)
``pool_out``       12     a frame popped while another frame of its     step 10
                          stream is still held (``c_pop_behind``)
``pool_reach``     14     every cover point above, a short frame in a   step 13
                          quarter, a dropped frame's subslot granted
                          again, a pop and a free
=================  =====  ===========================================  ==================

All seven pass (``make formal``). Run two at a time on two cores of the
shared 8-core machine (``taskset -c 6`` and ``taskset -c 7``), at a load
average of about 6, their CPU times were 89 seconds for the ownership proof,
15, 16 and 59 for the decoder, BCH and output proofs, 26 for the reach check,
76 for the invariant check and 10 for the answer proof, with wall times within
3 seconds of these. Each has a limit of 1,800 seconds in ``pool.sby``, and
the invariant check one of 900.


The deinterleaver's control, ``mgz_tdi_blocks``, is proved at two streams with
TI blocks of 1 to 4 FEC blocks. A refused TI block has no cells, and an
accepted one any cell count N_cells with 2^(N_d - 1) < N_cells <= 2^N_d for N_d
from 11 to 15. The harness drives the control's other neighbours within their
rules: the cell input takes only on a free entry and one take at a time,
writes end in take order, fills end in hand-over order and only while handed
over and not dropped, read-outs end in admission order, and the cell input
takes and ends the lock of an offer as the specification allows. Every result
(write, fill and read error, outcome, pool room) is free. Record fields that
the control only carries are built as constants (the generator words, the
frame other than its two bank bits, and the shape other than N_cells, N_d,
N_FEC and the base). The properties sit in ``mgz_tdi_order_chk``, which sees
the control's ports only and keeps its own record of each stream's two TI
blocks, each FEC buffer's content and each stream's P counter. The unit's
bound checker ``mgz_tdi_chk`` instantiates it, so every simulation of the unit
runs the same properties as implications.

=========================  ====================================================
property                   statement
=========================  ====================================================
``a_free_entry``,          a stream shows a free entry only while it holds
``a_entry_in_turn``,       fewer than two TI blocks, its entries are used in
``a_take_in_turn``         turn, and a take lands on an entry no TI block holds
``a_fill_in_order``        each fill reads the stream's next FEC block in
                           order, past the FEC blocks of failed TI blocks and
                           back to the withdrawn one, from a TI block whose
                           write has ended without error
``a_open_fill_held``,      no fill runs on an entry that is free, so no TI
``a_take_buffers_clear``   buffer is written while it is read
``a_fill_buffer_idle``,    a fill starts only in an empty buffer, a read-out
``a_start_buffer``,        only in the full buffer that holds the admitted FEC
``a_drop_not_reading``     block, and no drop touches a buffer being read out
``a_offer_fields``,        the offer is the stream's next FEC block to leave,
``a_offer_error``          with its TI block's fields, ``last`` on its last FEC
                           block and the error of its TI block, write or fill
``a_start_admitted``,      every admission starts one read-out, in its cycle or
``a_start_due``            the next, and no read-out starts otherwise
``a_start_shift``          the read-out's shift is P(r), the r-th bit-reversal
                           candidate below N_cells, counted by the checker from
                           every FEC block that leaves
``a_start_job``            the read-out job carries the TI block's shape
``a_offer_stable``,        the offer holds while shown, stays while locked, is
``a_offer_kept_locked``,   withdrawn only when its stream has no pool room, and
``a_withdraw_*``           the stream's running fills are dropped with it
``a_bank_*``,              bank use and block events follow each take and each
``a_block_event*``         TI block's end within a cycle
=========================  ====================================================

Both proofs are bounded and use Bitwuzla. ``tdi_order`` leaves both streams
and every input free and is bounded at 18 cycles. ``tdi_deep`` keeps stream 0
alone busy, with pool room and the fill side always ready, so it reaches a
skipped P candidate within its bound of 26 cycles: the fourth FEC block of a
TI block is the first that can skip one, and ``tdi_reach`` first admits such
a block at step 24. The other cases occur within 18 cycles: a withdrawal with
the same stream's next FEC block in the other buffer (step 13), a FEC block of
a refused TI block leaving (step 9), a read error (step 12) and a return
(step 9). A later FEC block of a stream's second TI block is first admitted
at step 18, inside the bound of ``tdi_deep`` only, where a cover run of the
same harness with one stream reaches it at the same step.

Seven copies of the control, each with one planted fault, were run by hand
against these proofs, and each failed: a P counter that moves only at
admission (``a_start_shift``, at step 17, inside ``tdi_order``), a shift that never
skips a candidate (``a_start_shift``, ``tdi_deep`` only), an entry freed when
its last FEC block starts to fill (``a_free_entry``), a fill that starts in a
buffer being read out (``a_fill_buffer_idle``), a fill position that does not
advance, a fill from an entry whose write has not ended, and a withdrawal
that does not send the next fill back (each ``a_fill_in_order``).

All three pass (``make formal``). Run one at a time beside one other proof on
the shared machine, their wall times were 327 seconds for ``tdi_order``, 944
for ``tdi_deep`` and 120 for ``tdi_reach``. Each has a limit of 3,000 seconds
in ``tdi.sby``.


Gate-level simulation
---------------------

``make synth-top-small`` writes the small build's netlist, and two runs take
it through the project's simulator in four states, with the PDK's cell models,
their timing paths and checks off, and the macro models. The testbench is the
top-level one, built with ``MGZ_GATE_LEVEL`` defined, which leaves out the
performance monitor and the bound checkers that look inside the units. Both
runs are outside CI, because they need the netlist, whose synthesis took 4 to
12 minutes here.

``make gate-reset`` starts with every flop and every macro word unknown. Test
``reset_outputs_known`` applies both resets, keeps the block idle for 2,000
core cycles, writes and reads back one register and stays idle for 2,000 more.
It fails on any unknown bit of the valid, ready, last, response and interrupt
outputs of every port (``s_axil_awready``, ``s_axil_wready``,
``s_axil_bvalid``, ``s_axil_bresp``, ``s_axil_arready``, ``s_axil_rvalid``,
``s_axil_rresp``, ``m_axi_arvalid``, ``m_axi_rready``, ``m_axi_awvalid``,
``m_axi_wvalid``, ``m_axi_wlast``, ``m_axi_bready``, ``s_axis_tready``,
``irq_stream`` and ``irq_error``), sampled on every core clock edge after both
resets are released and on every satellite clock edge for ``s_axis_tready``.
A netlist copy with an unknown value planted on ``irq_error`` fails it.

``make gate-sim`` runs ``mem_qpsk`` on the netlist, with every flop and
every macro word unknown at the start as in ``make gate-reset``
(``GATE_START=random:N`` starts the flops from random values instead, as the
RTL runs do). For this the pool resets its subslot queues: the chunk queue's
kind and subslot, the decode and order queues and the links of the
per-stream done lists. The RTL uses their entries only together with a count
or a valid, but the cell models evaluate the synthesized and-or cells one at
a time, so an unwritten entry made a subslot state unknown as soon as the
first frame was granted, and from there the pool's room signal made
``m_axi_arvalid`` unknown. The netlist was not proved equal to the RTL.

=====================  ======================================  ==========
run                    result                                  wall time
=====================  ======================================  ==========
``make gate-reset``    pass, 4,017 core cycles sampled         1 min
``make gate-sim``      pass, 753 checks in 162,924 cycles      11 min
=====================  ======================================  ==========

Both runs were made on the netlist of the whole small build from ``make
synth-top-small`` on the final RTL (782,412 cells and 144,029 flops), on a
loaded machine, so their wall times include compilation and contention.
