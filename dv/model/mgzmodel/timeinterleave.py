"""DVB-T2 cell and time interleavers, the deinterleaver and its LPDDR layout.

The L_0 generator keeps an (N_d - 1)-bit register R_i. R_0 and R_1 are zero
and R_2 is 0...01. Each later step shifts the register one place toward bit 0
and puts the feedback bit, the parity of the register bits selected by the
taps, into the top bit (Fibonacci form). The taps must include bit 0, the bit
shifted out, or the step is not invertible. Candidate i has the top bit
i mod 2, and its low bit j is register bit permutation[j]. With maximal taps
the register runs from R_2 through all 2^(N_d - 1) - 1 nonzero states, an odd
period, so over i = 2 .. 2^N_d - 1 each nonzero state comes once with i even
and once with i odd, while R_0 and R_1 give 0 and 2^(N_d - 1). The candidates
of a full period are therefore a permutation of 0 .. 2^N_d - 1. A shift toward
the top bit works the same way with the taps mirrored, so the tap words below
are maximal for this form only. An even candidate is always below N_cells, so
of two consecutive candidates at least one is kept.
"""

import itertools
from dataclasses import dataclass
from functools import lru_cache

import numpy as np

from .codes import N_NORMAL, N_SHORT

COLS_T2 = 5
MAX_COLS = 8
MAX_N_FEC = 1023
MAX_COLUMNS = 2048
MAX_TI_CELLS = 2**19 + 2**15
CELL_BYTES = 4
BURST_BYTES = 64
N_D_RANGE = range(11, 16)

# DVB-T2 FEC block sizes in cells, by frame length and bits a cell
T2_BITS = (2, 4, 6, 8)
T2_N_CELLS = {(n, bits): n // bits for n in (N_NORMAL, N_SHORT) for bits in T2_BITS}


class TableError(Exception):
    pass


@dataclass(frozen=True)
class Generator:
    n_d: int
    taps: int
    permutation: tuple

    @property
    def register_bits(self):
        return self.n_d - 1


# taps are the first maximal ones of find_maximal_taps(); the permutations
# are fixed shuffles, neither the identity nor their own inverse
TEAM_GENERATORS = {
    11: Generator(11, 0x0009, (9, 2, 7, 4, 0, 6, 5, 3, 1, 8)),
    12: Generator(12, 0x0005, (8, 5, 4, 0, 7, 10, 1, 9, 2, 6, 3)),
    13: Generator(13, 0x0107, (6, 8, 4, 2, 10, 9, 1, 3, 11, 5, 0, 7)),
    14: Generator(14, 0x0027, (4, 7, 5, 1, 10, 0, 3, 12, 9, 8, 11, 6, 2)),
    15: Generator(15, 0x1007, (12, 2, 5, 11, 0, 7, 10, 9, 13, 4, 6, 3, 8, 1)),
}


def n_d_for(n_cells):
    """N_d with 2^(N_d - 1) < N_cells <= 2^N_d."""
    if n_cells < 2:
        raise TableError("FEC block of %d cells" % n_cells)
    return (n_cells - 1).bit_length()


def register_period(bits, taps):
    """Steps until the register returns to 0...01, or None."""
    top = bits - 1
    state = 1
    for step in range(1, 2**bits + 1):
        feedback = bin(state & taps).count("1") & 1
        state = (state >> 1) | (feedback << top)
        if state == 1:
            return step
    return None


def find_maximal_taps(n_d):
    """First maximal tap mask by number of taps, then by value."""
    bits = n_d - 1
    for count in range(1, bits + 1):
        for others in itertools.combinations(range(1, bits), count - 1):
            taps = 1 | sum(1 << b for b in others)
            if register_period(bits, taps) == 2**bits - 1:
                return taps
    raise TableError("no maximal taps for N_d = %d" % n_d)


def registers(generator, count):
    """R_0 .. R_(count - 1)."""
    bits = generator.register_bits
    if not generator.taps & 1 or generator.taps >> bits:
        raise TableError("taps 0x%x do not suit a %d-bit register" % (generator.taps, bits))
    top = bits - 1
    out = np.zeros(count, dtype=np.int64)
    state = 1
    for i in range(2, count):
        out[i] = state
        feedback = bin(state & generator.taps).count("1") & 1
        state = (state >> 1) | (feedback << top)
    return out


@lru_cache(maxsize=None)
def candidates(generator):
    """The L_0 candidates of a full period, i = 0 .. 2^N_d - 1."""
    bits = generator.register_bits
    if sorted(generator.permutation) != list(range(bits)):
        raise TableError("bit permutation %s is not one of %d bits" % (generator.permutation, bits))
    size = 2**generator.n_d
    register = registers(generator, size)
    out = (np.arange(size, dtype=np.int64) & 1) << bits
    for j, source in enumerate(generator.permutation):
        out |= ((register >> source) & 1) << j
    out.flags.writeable = False
    return out


def check_generator(generator):
    """Raise TableError unless a full period is a permutation of 0 .. 2^N_d - 1."""
    values = candidates(generator)
    if not np.array_equal(np.sort(values), np.arange(values.size)):
        missing = np.setdiff1d(np.arange(values.size), values)
        raise TableError(
            "N_d = %d, taps 0x%x: %d of %d values never come out, first %s"
            % (generator.n_d, generator.taps, missing.size, values.size, missing[:4].tolist())
        )


def _generator_for(generators, n_cells):
    n_d = n_d_for(n_cells)
    if n_d not in generators:
        raise TableError("no generator loaded for N_d = %d" % n_d)
    return generators[n_d]


@lru_cache(maxsize=None)
def l0(generator, n_cells):
    """L_0(q) for q = 0 .. N_cells - 1: the candidates below N_cells in order."""
    if n_d_for(n_cells) != generator.n_d:
        raise TableError("%d cells need N_d = %d, not %d" % (n_cells, n_d_for(n_cells), generator.n_d))
    values = candidates(generator)
    kept = values[values < n_cells]
    if not np.array_equal(np.sort(kept), np.arange(n_cells)):
        raise TableError("N_d = %d gives no permutation of %d addresses" % (generator.n_d, n_cells))
    kept.flags.writeable = False
    return kept


def l0_two_ahead(generator, n_cells):
    """L_0 as the address generator steps it: it looks at candidates i and
    i + 1, emits i and steps once when i is below N_cells, otherwise emits
    i + 1 and steps twice."""
    values = candidates(generator)
    out = []
    i = 0
    while len(out) < n_cells:
        # the look-ahead past the period's end is never emitted
        first = int(values[i])
        second = int(values[i + 1]) if i + 1 < values.size else n_cells
        if first < n_cells:
            out.append(first)
            i += 1
        elif second < n_cells:
            out.append(second)
            i += 2
        else:
            raise TableError("candidates %d and %d both skipped at i = %d" % (first, second, i))
    return out


def p_candidate(n_d, counter):
    """Bit reversal of the counter over N_d bits."""
    if not 0 <= counter < 2**n_d:
        raise TableError("P counter %d past N_d = %d bits" % (counter, n_d))
    reversed_bits = 0
    for b in range(n_d):
        reversed_bits |= ((counter >> b) & 1) << (n_d - 1 - b)
    return reversed_bits


def shifts(n_cells, n_fec):
    """P(0) .. P(N_FEC - 1), the candidates below N_cells in counter order."""
    n_d = n_d_for(n_cells)
    out = []
    counter = 0
    while len(out) < n_fec:
        value = p_candidate(n_d, counter)
        if value < n_cells:
            out.append(value)
        counter += 1
    return out


class ShiftCounter:
    """One stream's P counter: P is found at admission by stepping at most
    twice from the counter, which advances past the FEC block's candidate
    only when the block leaves by any path."""

    def __init__(self, n_cells):
        self.n_cells = n_cells
        self.n_d = n_d_for(n_cells)
        self.counter = 0
        self.steps = 0

    def _kept(self):
        counter = self.counter
        for steps in (1, 2):
            value = p_candidate(self.n_d, counter)
            if value < self.n_cells:
                self.steps = steps
                return counter, value
            counter += 1
        raise TableError("two P candidates skipped from counter %d" % self.counter)

    def admit(self):
        return self._kept()[1]

    def leave(self):
        counter, value = self._kept()
        self.counter = counter + 1
        return value


def cell_addresses(generator, n_cells, shift):
    """L_r(q) = (L_0(q) + P(r)) mod N_cells, with one conditional subtraction."""
    if not 0 <= shift < n_cells:
        raise TableError("shift %d out of 0 .. %d" % (shift, n_cells - 1))
    address = l0(generator, n_cells) + shift
    return np.where(address >= n_cells, address - n_cells, address)


def cell_interleave(block, generator, shift):
    """Transmitter: cell q goes to position L_r(q)."""
    out = np.empty_like(block)
    out[cell_addresses(generator, block.size, shift)] = block
    return out


def time_interleave(blocks, cols):
    """Transmitter: FEC block r fills columns COLS x r .. COLS x r + COLS - 1
    column by column, and the matrix is read row by row."""
    n_fec, n_cells = blocks.shape
    n_r = n_cells // cols
    n_c = cols * n_fec
    k = np.arange(n_cells)
    row, column = k % n_r, k // n_r
    out = np.empty(n_fec * n_cells, dtype=blocks.dtype)
    for r in range(n_fec):
        out[row * n_c + cols * r + column] = blocks[r]
    return out


def transmit(blocks, generators=TEAM_GENERATORS, cols=COLS_T2):
    """A TI block's cells in the order they leave the time interleaver."""
    blocks = np.asarray(blocks)
    n_fec, n_cells = blocks.shape
    check_shape(n_cells, n_fec, cols)
    generator = _generator_for(generators, n_cells)
    interleaved = np.stack(
        [cell_interleave(blocks[r], generator, p) for r, p in enumerate(shifts(n_cells, n_fec))]
    )
    return time_interleave(interleaved, cols)


def check_shape(n_cells, n_fec, cols):
    if not 1 <= n_fec <= MAX_N_FEC:
        raise TableError("N_FEC %d out of 1 .. %d" % (n_fec, MAX_N_FEC))
    if cols < 1 or n_cells % cols:
        raise TableError("%d cells are not a whole number of %d columns" % (n_cells, cols))
    if cols * n_fec > MAX_COLUMNS:
        raise TableError("N_c = %d above %d" % (cols * n_fec, MAX_COLUMNS))


def tile_height(n_c):
    if n_c <= 512:
        return 16
    if n_c <= 1024:
        return 8
    if n_c <= MAX_COLUMNS:
        return 4
    raise TableError("N_c = %d above %d" % (n_c, MAX_COLUMNS))


def _round_up(value, unit):
    return -(-value // unit) * unit


@dataclass(frozen=True)
class Layout:
    """A TI block in its TI buffer: bands of B rows, tiles of B cells of one
    column in row order, band pitch rounded up to a burst."""

    n_cells: int
    n_fec: int
    cols: int = COLS_T2

    def __post_init__(self):
        check_shape(self.n_cells, self.n_fec, self.cols)

    @property
    def n_r(self):
        return self.n_cells // self.cols

    @property
    def n_c(self):
        return self.cols * self.n_fec

    @property
    def tile(self):
        return tile_height(self.n_c)

    @property
    def rows(self):
        return _round_up(self.n_r, self.tile)

    @property
    def bands(self):
        return self.rows // self.tile

    @property
    def pitch(self):
        return _round_up(self.tile * self.n_c * CELL_BYTES, BURST_BYTES)

    @property
    def size_bytes(self):
        return self.bands * self.pitch

    @property
    def padded_cells(self):
        return self.rows * self.n_c

    @property
    def cells(self):
        return self.n_r * self.n_c

    def address(self, row, column):
        """Byte offset of a cell in the TI buffer."""
        band, within = divmod(row, self.tile)
        return band * self.pitch + (column * self.tile + within) * CELL_BYTES

    def write_bursts(self):
        """Burst offsets of the write side, every band as consecutive bursts."""
        return np.arange(0, self.size_bytes, BURST_BYTES)

    def read_range(self, r, band):
        """Bytes of FEC block r's COLS adjacent tiles in a band."""
        start = band * self.pitch + self.cols * r * self.tile * CELL_BYTES
        return start, start + self.cols * self.tile * CELL_BYTES

    def read_bursts(self, r):
        """Burst offsets that read FEC block r, each band's range widened to
        burst boundaries."""
        out = []
        for band in range(self.bands):
            start, end = self.read_range(r, band)
            out.extend(range(start - start % BURST_BYTES, _round_up(end, BURST_BYTES), BURST_BYTES))
        return np.array(out, dtype=np.int64)

    def traffic(self):
        """LPDDR bytes written and read for the whole TI block."""
        # every band starts on a burst, so each band costs FEC block r the same bursts
        start = self.cols * np.arange(self.n_fec) * self.tile * CELL_BYTES
        end = start + self.cols * self.tile * CELL_BYTES
        bursts = (-(-end // BURST_BYTES) - start // BURST_BYTES).sum()
        return self.size_bytes, int(bursts) * self.bands * BURST_BYTES

    def bytes_per_cell(self):
        """Bytes written and read a cell of the TI block."""
        written, read = self.traffic()
        return written / self.cells, read / self.cells


def legal_layouts(cols_choices=(COLS_T2, 1)):
    """Every DVB-T2 TI block of at most 2^19 + 2^15 cells."""
    for n_cells in sorted(set(T2_N_CELLS.values())):
        for cols in cols_choices:
            for n_fec in range(1, min(MAX_N_FEC, MAX_TI_CELLS // n_cells) + 1):
                if cols * n_fec <= MAX_COLUMNS:
                    yield Layout(n_cells, n_fec, cols)


def minimum_ti_buffer():
    """The TI buffer size that takes every legal TI block, and the block that needs it."""
    largest = max(legal_layouts(), key=lambda layout: layout.size_bytes)
    return largest.size_bytes, largest


def check_take(n_cells, n_fec, cols, buffer_bytes, generators=TEAM_GENERATORS):
    """The table checks at the take; any failure ends the TI block with TABLE."""
    check_shape(n_cells, n_fec, cols)
    # the transmitter takes any COLS, the unit at most 8
    if cols > MAX_COLS:
        raise TableError("COLS %d above %d" % (cols, MAX_COLS))
    _generator_for(generators, n_cells)
    layout = Layout(n_cells, n_fec, cols)
    if layout.size_bytes > buffer_bytes:
        raise TableError("padded TI block of %d bytes in a TI buffer of %d" % (layout.size_bytes, buffer_bytes))
    return layout


class TiBuffer:
    """One TI buffer in LPDDR as 4-byte cells, written and read in bursts."""

    PAD = np.int64(-1)

    def __init__(self, layout, buffer_bytes=None):
        self.layout = layout
        size = layout.size_bytes if buffer_bytes is None else buffer_bytes
        if size % BURST_BYTES or size < layout.size_bytes:
            raise TableError("TI buffer of %d bytes for a block of %d" % (size, layout.size_bytes))
        self.memory = np.full(size // CELL_BYTES, self.PAD, dtype=np.int64)
        self.bytes_written = 0
        self.bytes_read = 0

    def write(self, stream):
        """Corner turn: B rows at a time, written out band by band in column order."""
        lay = self.layout
        matrix = np.full((lay.rows, lay.n_c), self.PAD, dtype=np.int64)
        matrix[: lay.n_r] = np.asarray(stream, dtype=np.int64).reshape(lay.n_r, lay.n_c)
        pitch_cells = lay.pitch // CELL_BYTES
        image = np.full((lay.bands, pitch_cells), self.PAD, dtype=np.int64)
        tiles = matrix.reshape(lay.bands, lay.tile, lay.n_c).transpose(0, 2, 1)
        image[:, : lay.tile * lay.n_c] = tiles.reshape(lay.bands, -1)
        image = image.reshape(-1)
        self.memory[: image.size] = image
        self.bytes_written += image.size * CELL_BYTES

    def read_columns(self, r):
        """FEC block r's COLS columns, column-major with padded rows."""
        lay = self.layout
        start, end = lay.read_range(r, 0)
        low, high = start - start % BURST_BYTES, _round_up(end, BURST_BYTES)
        pitch_cells = lay.pitch // CELL_BYTES
        bands = self.memory[: lay.bands * pitch_cells].reshape(lay.bands, pitch_cells)
        widened = bands[:, low // CELL_BYTES : high // CELL_BYTES]
        self.bytes_read += widened.size * CELL_BYTES
        kept = widened[:, (start - low) // CELL_BYTES : (end - low) // CELL_BYTES]
        tiles = kept.reshape(lay.bands, lay.cols, lay.tile)
        return tiles.transpose(1, 0, 2).reshape(lay.cols, lay.rows)


def read_out(columns, n_r, addresses):
    """FEC buffer read at L_r(q); the column comes from comparing the address
    with the column boundaries."""
    boundaries = n_r * np.arange(1, columns.shape[0])
    column = (addresses[:, None] >= boundaries[None, :]).sum(axis=1)
    row = addresses - column * n_r
    return columns[column, row]


def receive(stream, n_cells, n_fec, generators=TEAM_GENERATORS, cols=COLS_T2, buffer_bytes=None):
    """Deinterleave a TI block through its TI buffer; returns the FEC blocks
    in decoding order and the TI buffer with its byte counts."""
    layout = Layout(n_cells, n_fec, cols)
    generator = _generator_for(generators, n_cells)
    buffer = TiBuffer(layout, buffer_bytes)
    buffer.write(stream)
    counter = ShiftCounter(n_cells)
    blocks = np.empty((n_fec, n_cells), dtype=np.int64)
    for r in range(n_fec):
        columns = buffer.read_columns(r)
        blocks[r] = read_out(columns, layout.n_r, cell_addresses(generator, n_cells, counter.admit()))
        counter.leave()
    return blocks, buffer
