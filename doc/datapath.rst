Datapath arithmetic
===================

This chapter fixes every width, rounding step and ordering rule that the
reference model must match bit for bit. Integers are two's complement unless
stated otherwise. ``sat(x, M)`` clamps ``x`` to the symmetric range ``-M`` to
``+M``. A positive LLR favours bit value 0.

Demapper
--------

Each cell carries a signed 12-bit I and Q and an unsigned 8-bit channel-state
weight ``csi``. The frame carries an unsigned 16-bit noise scale ``ns`` (from
the memory descriptor or from the satellite stream's register). The table set
gives the modulation class, the number of bits per cell ``b`` (2 to 12), the
point count, the QAM step ``A`` and the output shift ``S`` (0 to 63). Table set
word layouts are in :doc:`interface`.

The demapper produces ``b`` raw metrics ``raw[k]``, ``k = 0 .. b-1``, per cell,
then weights and saturates each one in the same way for every class.

Exhaustive search (class 0)
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The table set holds up to 32 points ``(PI[j], PQ[j])``, signed 12-bit, and a
label ``L[j]`` of up to 5 bits. Only the first ``npoints`` entries take part.

.. code-block:: text

   dI[j] = I - PI[j]                       13 bits signed
   dQ[j] = Q - PQ[j]                       13 bits signed
   d[j]  = dI[j]*dI[j] + dQ[j]*dQ[j]       27 bits unsigned
   m0[k] = min over j with bit k of L[j] == 0 of d[j]
   m1[k] = min over j with bit k of L[j] == 1 of d[j]
   raw[k] = m1[k] - m0[k]                  28 bits signed

Bit ``k`` of the label is bit ``k`` of ``L[j]`` (bit 0 is the least
significant). If no loaded point has bit ``k`` equal to 0 (or 1), ``m0[k]``
(or ``m1[k]``) is taken as ``2**27 - 1``. Only ``k < b`` is produced.

Square QAM (class 1)
~~~~~~~~~~~~~~~~~~~~

For ``2**b``-QAM each axis carries ``h = b / 2`` bits. The axis levels are
``(2u - (2**h - 1)) * A`` for ``u = 0 .. 2**h - 1``. Per axis value ``y``
(signed 12-bit), the piecewise-linear metrics are

.. code-block:: text

   L[0] = y
   L[n] = (A << (h - n)) - |L[n-1]|        for n = 1 .. h-1, 18 bits signed

Cell bit ``2n`` is ``L[n]`` of the I axis and cell bit ``2n + 1`` is ``L[n]``
of the Q axis, so ``raw[2n] = L_I[n]`` and ``raw[2n+1] = L_Q[n]``. The matching
Gray labelling is: bit ``2n`` (``2n+1``) is 0 when ``L[n]`` is positive for the
point's own I (Q) level.

Rotated square QAM (class 2)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Only memory frames carry this class. Transmitted cell ``i`` holds the I
component of constellation point ``i`` and the Q component of point ``i - 1``
(modulo the frame's cell count ``n``), so the memory lane pairs the received
cells before the demapper. Cell ``c`` of the frame is demapped from

.. code-block:: text

   I  = I_rx[c]          wI = csi_rx[c]
   Q  = Q_rx[c + 1]      wQ = csi_rx[c + 1]       for c = 0 .. n-2
   Q  = Q_rx[0]          wQ = csi_rx[0]           for c = n-1

For ``2**b`` points, ``h = b / 2`` (b is 2, 4, 6 or 8) and ``a`` and ``e``
run over the odd integers from ``-(2**h - 1)`` to ``2**h - 1``. The table set
gives the signed 12-bit basis ``U1, U2, V1, V2``, and point ``(a, e)`` lies at

.. code-block:: text

   sI = a*U1 + e*U2                         |sI| <= 2047 by the table check
   sQ = a*V1 + e*V2                         |sQ| <= 2047
   m(a, e) = wI*(I - sI)**2 + wQ*(Q - sQ)**2   33 bits unsigned

The label of point ``(a, e)`` has bit ``2n`` equal to ``g_n(a)`` and bit
``2n + 1`` equal to ``g_n(e)``, ``n = 0 .. h-1``, where ``g`` is the Gray
labelling of square QAM at step 1:

.. code-block:: text

   L[0] = v
   L[n] = (1 << (h - n)) - |L[n-1]|        for n = 1 .. h-1
   g_n(v) = 1 if L[n] < 0 else 0

A zero basis rotation (``U2 = V1 = 0``, ``U1 = V2 = A``) therefore labels its
points as class 1 does. The raw metric of bit ``k`` is

.. code-block:: text

   m0[k]  = min of m(a, e) over the points whose label bit k is 0
   m1[k]  = min of m(a, e) over the points whose label bit k is 1
   raw[k] = m1[k] - m0[k]                  34 bits signed

The result is exact, so it depends only on these definitions and not on how
the minima are found. The demapper finds them without forming all points, by
the row and column method in :doc:`architecture`, which takes these values of
a cell:

.. code-block:: text

   P    = wI*U1**2 + wQ*V1**2               31 bits unsigned
   R    = wI*U2**2 + wQ*V2**2               31 bits unsigned
   X    = 2*(wI*U1*U2 + wQ*V1*V2)           31 bits signed
   F    = wI*I*U1 + wQ*Q*V1                 32 bits signed
   G    = wI*I*U2 + wQ*Q*V2                 32 bits signed
   K(a) = a*X - 2*G                         33 bits signed (rows)
   L(e) = e*X - 2*F                         33 bits signed (columns)
   4*j*R, 4*j*P                             30 bits unsigned, 1 <= j <= 2**(h-1) - 1
   a*a*P, e*e*R                             31 bits unsigned
   M(a) = min over e of m(a, e) - E         34 bits signed (rows, and N(e) for columns)
   E    = wI*I**2 + wQ*Q**2

Each value fits its width for every basis that the table check accepts and
every level and step of the size. The demapper leaves out ``E``, which every
point of a cell shares, so that ``raw[k]`` is the difference of two row (even
``k``) or column (odd ``k``) minima, and it adds the terms of ``M`` modulo
``2**34``.

Weighting, rounding and saturation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. code-block:: text

   w    = (csi * ns) >> 8                  16 bits unsigned, classes 0 and 1
   w    = ns                                16 bits unsigned, class 2
   p    = raw[k] * w                        50 bits signed
   mag  = |p|
   r    = (mag + (1 << (S-1))) >> S         for S >= 1
   r    = mag                               for S == 0
   llr  = sign(p) * min(r, 31)              6 bits signed

Rounding is half away from zero and saturation is symmetric, so ``llr`` lies
in -31 to +31 and ``-32`` never occurs. The weights of class 2 act inside its
metric, so its ``S`` is about 8 larger than that of class 0 for the same
scale.

Bit deinterleaver
-----------------

Cells of a frame are numbered ``c = 0, 1, ...`` in arrival order and cell bit
``k`` is the ``k``-th demapper output. The frame has ``N`` bits (64,800 or
16,200), ``K`` information bits and ``Q = (N - K) / 360`` parity groups.

Sequential mode (mode 0):

.. code-block:: text

   i = c * b + k

Column-row mode (mode 1) with ``Nc`` columns, ``Nr = N / Nc`` rows, column
twists ``T[col]`` and the demultiplexing table ``D[e]`` (``e = 0 .. Nc-1``):

.. code-block:: text

   per_row = Nc / b                        1 or 2 cells per row
   r   = c div per_row                     row
   e   = (c mod per_row) * b + k           position in the row
   col = D[e]
   i   = col * Nr + ((r - T[col]) mod Nr)

``Nc`` must be a multiple of ``b`` and ``Nc / b`` must be 1 or 2. ``i`` is the
codeword index delivered by the interleaver. If the table set enables parity
reordering, an index ``i >= K`` is then moved to its quasi-cyclic position:

.. code-block:: text

   j = i - K
   i = K + (j mod Q) * 360 + (j div Q)

The pool stores codeword position ``i`` as group ``i div 360``, lane
``i mod 360``. The hardware never divides; it steps per-column counters.

LDPC decoder
------------

Formats: channel LLRs are 6-bit (-31 to +31), APP values 8-bit (-127 to +127),
check-message magnitudes 5-bit (0 to 31) with a separate sign. Every addition
saturates with ``sat(x, 127)``.

Graph
~~~~~

A code is a list of circulant descriptors in decoding order, grouped into
layers by the last-in-layer flag. Layer ``l`` is row group ``l`` (360 check
rows). A descriptor with group ``g`` and shift ``s`` connects check row ``r``
(``r = 0 .. 359``) of its layer to codeword bit ``360 * g + ((r + s) mod 360)``.
A descriptor with the staircase flag has no edge at check row 0. A descriptor
with the repeat flag has the same group as the descriptor before it in the
same layer.

Layer update
~~~~~~~~~~~~

For every layer in descriptor order, and every check row ``r`` of that layer,
with ``e`` running over the layer's descriptors in order (``e = 0 .. d-1``):

.. code-block:: text

   a[e]     = APP[g_e][(r + s_e) mod 360]  value before the layer
   R_old[e] = 0 in the first iteration, else the stored message
   q[e]     = sat(a[e] - R_old[e], 127)
   m[e]     = min(|q[e]|, 31)
   sg[e]    = 1 if q[e] < 0 else 0
   min1     = smallest m[e], idx = lowest e that has it
   min2     = smallest m[e] over e != idx
   S        = xor of sg[e]

An absent edge (staircase descriptor, row 0) takes no part in ``min1``,
``min2``, ``idx`` or ``S``. A layer row with one present edge has ``min2 = 31``.

The correction is applied once, when min1 and min2 are stored:

.. code-block:: text

   normalized:  c(x) = (x * P) >> 3        P = ms_param, 1 to 8
   offset:      c(x) = max(x - P, 0)       P = ms_param, 0 to 15
   R_new[e]     = (S xor sg[e] ? -1 : +1) * (e == idx ? c(min2) : c(min1))

An absent edge has ``R_old = R_new = 0``. The stored message for the next
iteration is ``R_new``. The new APP value is

.. code-block:: text

   APP[g_e][(r + s_e) mod 360] = sat(q[e] + R_new[e], 127)

If a group appears ``n`` times in a layer (the first descriptor and ``n - 1``
following ones with the repeat flag), every occurrence reads the same value
``a`` from before the layer. The first occurrence writes
``W1 = sat(q1 + R_new1, 127)``. Each later occurrence ``k`` writes
``Wk = sat(W(k-1) + R_newk - R_oldk, 127)`` at each lane, where ``R_newk`` and
``R_oldk`` are the messages of the occurrence's own row for that lane.

Hard decision and termination
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The hard decision of a value ``v`` is 1 when ``v < 0``. A check row holds when
the xor of the hard decisions of its present ``a[e]`` is 0. An iteration has
converged when every row of every layer held and no write-back changed the hard
decision of any lane (the final written value against the value read before
the layer). The decoder stops:

* after the first iteration that converged (stop reason converged),
* after iteration ``cap`` (stop reason cap), with ``cap`` values below 1
  taken as 1,
* before iteration ``i + 1`` (``i >= 1``) when ``i < cap``, no whole normal
  slot is free and ``i >= budget`` (stop reason budget). The slot state is
  the one in the cycle after the last circulant of iteration ``i`` issues.

The stop reason is converged whenever the last completed iteration converged.
The reported iteration count is the number of completed iterations. The
output hard decisions are those of the APP values after the last completed
iteration.

Schedule and hazards
~~~~~~~~~~~~~~~~~~~~

Write-back is one write a cycle in issue order. The writes of a layer form
one run of ``d`` consecutive cycles, which starts in cycle
``max(t_last + 13, w_prev + 1)``, where ``t_last`` is the issue cycle of the
layer's last circulant and ``w_prev`` the cycle of the write before the run
(of any layer or frame). With no stall and no backlog, a circulant issued in
cycle ``t`` therefore writes in cycle ``t + 12 + max(d_prev, d)``, and in
steady state the latency is 12 plus the largest layer degree since the last
gap in issue. The code builder schedules against this running maximum. In the
small build the same rule holds in quarter-circulant cycles: the four quarters
of a circulant issue and write back in consecutive cycles, a layer's run is
``4d`` cycles long, ``t_last`` is the issue cycle of quarter 0 of the layer's
last circulant, and a group's write is outstanding until its fourth quarter
has been written.

A circulant may issue in a cycle only when no write to its group is
outstanding, so a read issued in the cycle after the write sees the written
value. Repeated occurrences are exempt from waiting on their own layer's
writes, and a group's first occurrence and its repeats issue in consecutive
cycles with nothing between them.

BCH
---

The field for normal frames is GF(2^16) with primitive polynomial
``x^16 + x^5 + x^3 + x^2 + 1`` and for short frames GF(2^14) with
``x^14 + x^7 + x^5 + x^3 + 1``, ``alpha`` a root of it. The code is the
narrow-sense binary BCH code of designed distance ``2t + 1`` (roots
``alpha^1`` to ``alpha^2t``), shortened to ``N_bch = K`` bits, with ``K_bch``
data bits.

Codeword bit ``j`` (``j = 0 .. N_bch - 1``) is LDPC codeword bit ``j`` and is
the coefficient of ``x^(N_bch - 1 - j)``. Data bits come first. The decoder
computes ``S_i = c(alpha^i)`` for ``i = 1 .. 2t`` and runs Berlekamp-Massey.
A root of the locator at ``alpha^-(N_bch - 1 - j)`` marks bit ``j`` in error.
Only ``j = 0 .. N_bch - 1`` are searched. Let ``L`` be the final length
register of Berlekamp-Massey. The frame fails when ``L > t`` or when the
number of roots found differs from ``L``, and its data then leaves
uncorrected with a correction count of 0. Because the locator's degree never
exceeds ``L``, a locator whose degree is below ``L`` always fails; the
locator above ``t`` is not needed. ``T`` values above 12 act as 12, and
``T = 0`` gives no correction and never fails. Otherwise every root's bit is flipped and the correction count is
the number of roots. A frame with all syndromes zero has no corrections.

Output payload
--------------

A decoded frame's payload is its corrected bits ``0 .. K_bch - 1``. A bypass
frame's payload is its whole codeword of ``N`` hard decisions in quasi-cyclic
order (bit ``j`` is lane ``j mod 360`` of group ``j div 360``).
