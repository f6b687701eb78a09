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

Formal proofs
-------------

``make formal`` runs SymbiYosys at small sizes and prints a line a proof,
saying whether it is complete or bounded and at which depth. The rotator's
four-word shift at 12 lanes (a group of 12 values in four words of 3) is
proved equal to a plain rotation for every shift and quarter, by
k-induction. The sequencer, in an abstract write-back environment, never
issues a circulant on a group with a write still in the pipeline, across
frame switches and squashes, and a group's repeats follow their run without a
gap (bounded at 16 cycles in the large build and 17 in the small one). The
pool at two streams and three slots grants no subslot twice, keeps each
subslot in the state its owner expects and hands frames to the decoder, the
BCH and the output in order (bounded at 10 cycles). Reach checks show that
each bound contains the case it is meant for; the two that do not are listed
in :doc:`known_issues`.
