"""Bit deinterleaver: cell bits to quasi-cyclic codeword positions."""

import numpy as np

from .codes import CIRC
from .demap import CLASS_QAM, CLASS_ROTATED, CLASS_SEARCH, MODE_COLUMN_ROW, MODE_SEQUENTIAL, ROTATED_BITS, basis_in_range

# limits of the write buffer's parity tiles and of the column store
MAX_COLUMNS = 24
MAX_SEQUENTIAL_Q = 135
MAX_COLUMN_ROW_Q = 72
MAX_PARITY_COLUMNS = 2

LANE_MEM = 0
LANE_SAT = 1


class TableError(Exception):
    pass


def parity_columns(ts, n, k):
    """Columns of a column-row table set that hold parity bits (index K and up)."""
    return [c for c in range(ts.columns) if (c + 1) * ts.rows > k]


def check_served(ts, n, k, lane=LANE_MEM):
    """The table sets that the bit deinterleaver serves for a frame of the
    lane; any other one ends the frame with error code TABLE."""
    q = (n - k) // CIRC
    if k // CIRC >= n // CIRC:
        raise TableError("K_GROUPS %d is not below the frame's %d groups" % (k // CIRC, n // CIRC))
    if ts.cls == CLASS_SEARCH:
        if not 2 <= ts.bits <= 5:
            raise TableError("search class with %d bits a cell" % ts.bits)
    elif ts.cls == CLASS_QAM:
        if ts.bits % 2 or not 2 <= ts.bits <= 12:
            raise TableError("square QAM with %d bits a cell" % ts.bits)
    elif ts.cls == CLASS_ROTATED:
        if lane != LANE_MEM:
            raise TableError("rotated square QAM on the satellite lane")
        if ts.bits not in ROTATED_BITS:
            raise TableError("rotated square QAM with %d bits a cell" % ts.bits)
        if not basis_in_range(ts.bits, ts.basis):
            raise TableError("rotated basis %s leaves the 12-bit range" % (ts.basis,))
    else:
        raise TableError("invalid demapper class %d" % ts.cls)
    if ts.mode == MODE_SEQUENTIAL:
        if n % ts.bits:
            raise TableError("frame of %d bits is not a whole number of %d-bit cells" % (n, ts.bits))
        if ts.parity_reorder and not ts.bits <= q <= MAX_SEQUENTIAL_Q:
            raise TableError("sequential parity reordering with Q = %d and %d bits a cell" % (q, ts.bits))
        return
    if ts.mode != MODE_COLUMN_ROW:
        raise TableError("invalid interleaver mode %d" % ts.mode)
    if ts.columns not in (ts.bits, 2 * ts.bits) or ts.columns > MAX_COLUMNS:
        raise TableError("column count %d does not suit %d bits a cell" % (ts.columns, ts.bits))
    if ts.rows * ts.columns != n:
        raise TableError("rows %d times columns %d is not %d" % (ts.rows, ts.columns, n))
    twist = list(ts.twist) if ts.twist else [0] * ts.columns
    demux = list(ts.demux) if ts.demux else list(range(ts.columns))
    if any(not 0 <= value < ts.rows for value in twist[: ts.columns]):
        raise TableError("a column twist is not below the row count %d" % ts.rows)
    if sorted(demux[: ts.columns]) != list(range(ts.columns)):
        raise TableError("the demultiplexing list does not use every column")
    if ts.parity_reorder:
        columns = parity_columns(ts, n, k)
        if len(columns) > MAX_PARITY_COLUMNS or any(twist[c] for c in columns) or q > MAX_COLUMN_ROW_Q:
            raise TableError("column-row parity reordering with Q = %d over columns %s" % (q, columns))


def positions(ts, n, k, served=True, lane=LANE_MEM):
    """Codeword position of every cell bit, shape (cells, b).

    served=False skips the served-list check, for a transmitter that sends
    frames the engine must refuse.
    """
    if served:
        check_served(ts, n, k, lane)
    b = ts.bits
    cells = n // b
    c = np.arange(cells)[:, None]
    bit = np.arange(b)[None, :]
    if ts.mode == MODE_SEQUENTIAL:
        index = c * b + bit
    else:
        per_row = ts.columns // b
        rows = ts.rows
        r = c // per_row
        e = (c % per_row) * b + bit
        demux = np.array(ts.demux if ts.demux else list(range(ts.columns)), dtype=np.int64)
        twist = np.array(ts.twist if ts.twist else [0] * ts.columns, dtype=np.int64)
        column = demux[e]
        index = column * rows + (r - twist[column]) % rows
    if ts.parity_reorder:
        q = (n - k) // CIRC
        j = index - k
        index = np.where(index >= k, k + (j % q) * CIRC + j // q, index)
    if len(np.unique(index)) != n:
        raise TableError("interleaver tables do not give a permutation")
    return index.astype(np.int64)


def deinterleave(ts, n, k, llrs, lane=LANE_MEM):
    """Cell LLRs, shape (cells, b), to the codeword in quasi-cyclic order."""
    out = np.zeros(n, dtype=np.int8)
    out[positions(ts, n, k, lane=lane)] = llrs
    return out


def interleave(ts, n, k, codeword, served=True):
    """Codeword bits in quasi-cyclic order to cell bits, shape (cells, b)."""
    return np.asarray(codeword)[positions(ts, n, k, served)]
