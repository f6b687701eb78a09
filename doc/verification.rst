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

The decoder, the BCH decoder and the input datapath also have benches of
their own, because their corner cases are hard to reach from the ports. The
Berlekamp-Massey stage has a further bench that loads syndrome sets drawn
directly rather than computed from a received word, so that the final length
``L`` also exceeds ``t``. Its expected ``L`` and locator zero pattern come
from a separate textbook Berlekamp-Massey over galois fields.

Running
-------

``make test`` runs the model's self-tests, the unit benches and the top-level
tests on fixed seeds and ends with one line ``N passed, N failed``. A failing
test stays in the suite and is named in :doc:`known_issues`. ``make
mutants`` applies the deliberate test bugs of ``dv/mutants/mutants.tsv`` one
at a time to a copy of the tree and runs the test named for each.

CI runs ``.ci/run``. It installs make and the Python packages, checks that
every tool it calls is present, and runs ``make lint``, ``make test``,
``make elab``, ``make mutants``, ``make mutants-equiv``, ``make formal``,
``make test-verilator`` and ``make coverage``. The steps run side by side,
each with its log in ``build/ci``. ``make coverage`` starts when ``make
test`` and ``make test-verilator`` have finished, because it reuses their
builds. The run fails when any step fails, and it ends with each step's exit
code, wall time and CPU time.

Within the steps the work is spread over the cores that ``nproc`` reports.
``make test`` makes the builds and vector sets that its suites share with
``make -j`` first, then runs the suites side by side (``TEST_JOBS``). The
top-level tests run ``TB_JOBS`` at a time, one simulator thread each, and
``make mutants`` runs ``MUTANT_JOBS`` mutants at a time, each test stopping
at its first failing run. Every unit bench is built once under Verilator,
with coverage and its C++ at ``-O0`` (the decoder, whose throughput runs
are long, keeps Verilator's default optimization), and the same build serves
``make test`` and ``make coverage``. ``make test-verilator`` builds the small top under
Verilator with coverage and its C++ at ``-O0``, and runs ``mem_qpsk`` on it,
so the testbench keeps building and running in Verilator as well as in the
project's simulator. ``make coverage`` reuses that build and that run.

One run of ``.ci/run`` was timed on a clean clone, with an empty ``HOME``
and ``CI=true``, confined to two cores (``taskset -c 0,1``) of the shared
8-core machine while other work kept every core busy (load average 15 to 45)
and held most of the memory. Each step had well under its share of the two
cores, so the CPU time is the better guide. The vector sets were made first,
alone, in 194 s. That run built the decoder bench with its C++ at ``-O1``,
which also optimized Verilator's large initialization files, and one such
file alone took over 11 CPU minutes. ``make test`` was still building after
32 minutes, and the run was stopped there. The decoder now keeps Verilator's
default optimization, and the whole of ``.ci/run`` has not been timed since,
so its total on two cores and the coverage figures of the current set are
not measured (see :doc:`known_issues`).

==================  ===========  ==========  ===========================
step                wall time    CPU time    previous CI, wall and CPU
==================  ===========  ==========  ===========================
``lint``            380 s        89 s        68 s, 68 s
``elab``            29 s         5 s         5 s, 4 s
``mutants``         298 s        186 s       620 s, 524 s
``mutants-equiv``   1,168 s      369 s       74 s, 60 s
``formal``          1,084 s      335 s       353 s, 299 s
``test-verilator``  1,364 s      699 s       927 s, 771 s
``test``            not finished             2,609 s, 2,895 s
``coverage``        not started              not in CI
==================  ===========  ==========  ===========================

A second run, of the tree with the decoder at Verilator's default
optimization and timed the same way, had not finished ``make test`` when this
was written. Its vector sets took 135 s, ``lint`` 325 s (81 s CPU), ``elab``
21 s (5 s), ``mutants`` 284 s (183 s), ``mutants-equiv`` 248 s (53 s) and
``formal`` 731 s (256 s).

The previous ``.ci/run`` ran its steps one after another and took 77.6
minutes (77 CPU minutes) when timed the same way on two other cores of the
same machine. The equivalence proof of M07 and the pool proofs took three to
four times their CPU time in wall time, because they shared the two cores
with the other steps.

Mutants
-------

The mutant table holds deliberate test bugs: one-line faults on lines drawn
once with ``shuf`` across the units by ``dv/mutants/draw.sh``, half of them in
control logic, each with its old text, new text and the test that must catch
it. The table is committed before any mutant runs. A row leaves it only if its
line is gone or it does not build, and later draws only add rows. A unit's
rows join CI once the unit's own tests pass.

A mutant that no test can catch is proved equivalent instead. ``make
mutants-equiv`` puts the mutated copy of the satellite lane beside the
original in one miter, resets both together, leaves every input free and
proves with SymbiYosys (``abc pdr``, unbounded) that their outputs agree in
every cycle, data fields counted only with their valid.

Cover points
------------

The test plan's cover points are counted by Verilator in the coverage run.
The record points are bins of a covergroup in the scoreboard, sampled on the
status words of every record taken from an output ring. The port points are
cover properties of ``tb_cover`` on the ports of ``mgz_top``, and the pool
points are cover properties of the pool's order checker.

=======================  ===========================================================
cover point              case
=======================  ===========================================================
``cp_lane``              records of memory frames and of satellite frames
``cp_size``              records of normal and of short frames
``cp_bypass``            decoded records and bypass records
``cp_stop``              each stop reason: converged, cap, budget and none
``cp_bch``               no BCH correction, corrections, and a BCH failure
``cp_error``             each frame error code, none included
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

Coverage
--------

``make coverage`` runs the unit benches again on their coverage builds
from ``make test`` and the top-level tests below on the Verilator build of
the small top from ``make test-verilator``, merges the data with
``verilator_coverage`` and writes ``build/coverage/report.txt``. The unit
benches cannot reach the record, error, reset and interrupt cover points, so
the top-level set is the shortest one that reaches each of them once, judged
by the records and responses of each test: ``mem_qpsk``, ``bypass``,
``error_irq``, ``modes_budget``, ``stats``, ``axi_errors``,
``out_backpressure``, ``regs_access``, ``reset_core_traffic`` and
``reset_sat_traffic``. A top-level test's data and verdict are kept until
the build or the vectors change, so the ``mem_qpsk`` run of ``make
test-verilator`` serves both targets. The report gives the lines and branches hit in
each RTL folder and in total against the target of 90%, every exclusion with
its reason, every cover point of the table above with its count, and the
result of each run. Points in the testbench are not counted. Exclusions and
their reasons are kept in ``dv/coverage/exclusions.txt``, which the report
reads. A line is hit when any block that contains it ran, and a branch is
one arm of an ``if`` or a ``case`` item.

The figures below come from the one coverage run made so far, on the RTL
before the bit deinterleaver, cell input, decoder and RAM-wrapper changes
merged last. Only the RAM bench, the register bench in the large build and
the three top-level tests finished in it (``make coverage``, stopped after the
register bench, and ``make coverage-top``). They are below the target and
listed in :doc:`known_issues`. ``make coverage`` with the current builds and
top-level set has not been run to completion.

========  ==============  ==============
folder    lines           branches
========  ==============  ==============
bch       311/396 78.5%   113/132 85.6%
bitdi     865/952 90.9%   299/330 90.6%
cellin    534/670 79.7%   176/218 80.7%
common    73/108 67.6%    40/44 90.9%
demap     165/167 98.8%   67/68 98.5%
ldpc      285/297 96.0%   85/92 92.4%
out       218/232 94.0%   70/78 89.7%
pool      317/337 94.1%   138/158 87.3%
regs      499/503 99.2%   113/114 99.1%
seq       353/391 90.3%   120/132 90.9%
total     3620/4053 89.3% 1221/1366 89.4%
========  ==============  ==============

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
of 3) is proved equal to a plain rotation for every shift and quarter, by
k-induction. The sequencer, elaborated with four column groups in an
abstract write-back environment of 16 entries (every issue gets one write
notice in issue order, at any time after its layer has issued, and a squash
drops the rest), never issues a circulant on a group with a write still in
the pipeline, neither within a frame nor across a frame switch, and a group's
later quarters and repeats follow their run without a gap (bounded at 15
cycles in the large build and 18 in the small one). Its reach checks find,
within the same bounds, a frame that waits on the previous frame's write (at
11 and 17 cycles), a frame taken with its descriptors fetched ahead, a repeat
and a squash. The same properties run as concurrent assertions in the
decoder's bound checkers in every simulation.

The pool is proved at two streams and three slots (twelve subslots) with its
LLR and hard-decision stores replaced by empty shells, since they hold data
only. The harness drives every input within the rules of the neighbouring
units: requests and chunks stay put until taken, a stream's frames end in the
order they were granted, the decoder reports only frames it holds, the BCH
unit holds at most three frames and answers in order, and the output unit
pops only a shown head and frees only a frame it popped. Frame fields other
than stream, lane, size and a 4-bit index are held at zero, and flush, pause
and bypass stay off. The properties sit in ``mgz_pool_order_chk``, which sees the
pool's ports only and is also bound to the pool in the pool bench and in the
top-level testbench:

==================  ==========================================================
property            statement
==================  ==========================================================
``a_alloc_answer``  every accepted slot request is answered in the next cycle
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

Each proof is bounded and checks its own group of properties, so the solver
sees a smaller cone. The ownership proof also drops the rule that a stream's
frames end in order, which only widens what it covers. The reach check shows
the step at which each case first occurs, and every bound includes the cases
its properties name:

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

All five pass (``make formal``). The ownership proof takes about three
minutes of CPU time, the other three bounded proofs one minute or less each,
and the reach check one and a half.

