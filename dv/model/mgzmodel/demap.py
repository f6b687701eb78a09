"""Constellations, table sets and the bit-exact demapper."""

from dataclasses import dataclass, field

import numpy as np

IQ_MAX = 2047
METRIC_NONE = 2**27 - 1
LLR_MAX = 31
CLASS_SEARCH = 0
CLASS_QAM = 1
CLASS_ROTATED = 2
ROTATED_BITS = (2, 4, 6, 8)
MODE_SEQUENTIAL = 0
MODE_COLUMN_ROW = 1
PEAK = 1536


@dataclass
class TableSet:
    name: str
    cls: int
    bits: int
    points: list = field(default_factory=list)
    step: int = 0
    shift: int = 0
    mode: int = MODE_SEQUENTIAL
    parity_reorder: bool = False
    columns: int = 0
    rows: int = 0
    twist: list = field(default_factory=list)
    demux: list = field(default_factory=list)
    # rotated lattice basis (U1, U2, V1, V2), signed 12 bits
    basis: tuple = (0, 0, 0, 0)

    def words(self):
        """The 64 table-set words."""
        w = [0] * 64
        w[0] = (self.cls & 3) | ((self.bits & 0xF) << 4) | ((len(self.points) & 0x3F) << 8) | ((self.shift & 0x3F) << 16)
        w[1] = self.step & 0xFFF
        w[2] = (self.mode & 3) | (int(self.parity_reorder) << 4) | ((self.columns & 0x1F) << 8)
        w[3] = self.rows & 0xFFFF
        if self.cls == CLASS_ROTATED:
            u1, u2, v1, v2 = self.basis
            w[4] = (u1 & 0xFFF) | ((u2 & 0xFFF) << 12)
            w[5] = (v1 & 0xFFF) | ((v2 & 0xFFF) << 12)
        for j, (i, q, label) in enumerate(self.points):
            w[8 + j] = (i & 0xFFF) | ((q & 0xFFF) << 12) | ((label & 0x1F) << 24)
        for c in range(self.columns):
            twist = self.twist[c] if self.twist else 0
            demux = self.demux[c] if self.demux else c
            w[40 + c] = (twist & 0xFFFF) | ((demux & 0x1F) << 16)
        return w


def _signed12(value):
    value &= 0xFFF
    return value - 0x1000 if value & 0x800 else value


def from_words(words, name="words"):
    """A table set read back from its 64 words, as the engine decodes them."""
    cls = words[0] & 3
    count = (words[0] >> 8) & 0x3F
    columns = (words[2] >> 8) & 0x1F
    ts = TableSet(
        name,
        cls,
        (words[0] >> 4) & 0xF,
        points=[(_signed12(w), _signed12(w >> 12), (w >> 24) & 0x1F) for w in words[8 : 8 + min(count, 32)]],
        step=words[1] & 0xFFF,
        shift=(words[0] >> 16) & 0x3F,
        mode=words[2] & 3,
        parity_reorder=bool((words[2] >> 4) & 1),
        columns=columns,
        rows=words[3] & 0xFFFF,
        twist=[w & 0xFFFF for w in words[40 : 40 + min(columns, 24)]],
        demux=[(w >> 16) & 0x1F for w in words[40 : 40 + min(columns, 24)]],
    )
    if cls == CLASS_ROTATED:
        ts.basis = (_signed12(words[4]), _signed12(words[4] >> 12), _signed12(words[5]), _signed12(words[5] >> 12))
    return ts


def _gray(n):
    return n ^ (n >> 1)


def _ring(count, radius, phase, labels):
    out = []
    for k in range(count):
        angle = phase + 2 * np.pi * k / count
        out.append((int(round(radius * np.cos(angle))), int(round(radius * np.sin(angle))), labels[k]))
    return out


def qpsk_points():
    # bit 0 is the sign of I, bit 1 the sign of Q
    radius = PEAK * 0.75
    a = int(round(radius / np.sqrt(2)))
    return [(a, a, 0b00), (-a, a, 0b01), (a, -a, 0b10), (-a, -a, 0b11)]


def psk8_points():
    return _ring(8, PEAK * 0.75, np.pi / 8, [_gray(k) for k in range(8)])


def apsk16_points(gamma=3.15):
    outer = PEAK * 0.85
    inner = outer / gamma
    gray4 = [_gray(k) for k in range(16)]
    ring_labels = [v for v in gray4 if v < 12]
    return _ring(4, inner, np.pi / 4, [12 + _gray(k) for k in range(4)]) + _ring(12, outer, np.pi / 12, ring_labels)


def apsk32_points(gamma1=2.84, gamma2=5.27):
    outer = PEAK * 0.95
    inner = outer / gamma2
    middle = inner * gamma1
    gray5 = [_gray(k) for k in range(32) if _gray(k) < 28]
    return (
        _ring(4, inner, np.pi / 4, [28 + _gray(k) for k in range(4)])
        + _ring(12, middle, np.pi / 12, gray5[:12])
        + _ring(16, outer, np.pi / 16, gray5[12:])
    )


SEARCH_CONSTELLATIONS = {
    "qpsk": (2, qpsk_points),
    "8psk": (3, psk8_points),
    "16apsk": (4, apsk16_points),
    "32apsk": (5, apsk32_points),
}

QAM_BITS = {"16qam": 4, "64qam": 6, "256qam": 8, "1024qam": 10, "4096qam": 12}


def qam_step(bits):
    h = bits // 2
    return PEAK // (2**h - 1)


def modulation_bits(name):
    if name in SEARCH_CONSTELLATIONS:
        return SEARCH_CONSTELLATIONS[name][0]
    return QAM_BITS[name]


def table_set(name, modulation, shift, n, style="sequential", k=None):
    """A table set for one modulation and interleaver style.

    style is sequential, s2 (b columns, no twist, parity reordering; QPSK
    has no bit interleaver and stays sequential) or t2 (column twist and
    demultiplexing, parity already in quasi-cyclic order).
    """
    bits = modulation_bits(modulation)
    if modulation in SEARCH_CONSTELLATIONS:
        ts = TableSet(name, CLASS_SEARCH, bits, points=SEARCH_CONSTELLATIONS[modulation][1](), shift=shift)
    else:
        ts = TableSet(name, CLASS_QAM, bits, step=qam_step(bits), shift=shift)
    set_style(ts, n, style, reverse_demux=modulation == "8psk")
    return ts


def set_style(ts, n, style, reverse_demux=False):
    bits = ts.bits
    if style == "sequential":
        ts.mode = MODE_SEQUENTIAL
    elif style == "s2" and bits == 2:
        ts.mode = MODE_SEQUENTIAL
        ts.parity_reorder = True
    elif style == "s2":
        ts.mode = MODE_COLUMN_ROW
        ts.parity_reorder = True
        ts.columns = bits
        ts.rows = n // bits
        ts.twist = [0] * bits
        ts.demux = list(range(bits)) if not reverse_demux else list(reversed(range(bits)))
    elif style == "t2":
        per_row = 2 if bits >= 4 and 2 * bits <= 24 and n % (2 * bits) == 0 else 1
        columns = bits * per_row
        ts.mode = MODE_COLUMN_ROW
        ts.columns = columns
        ts.rows = n // columns
        ts.twist = [(3 * c) // 2 for c in range(columns)]
        # pairs of columns swap places, a stand-in for the demultiplexer
        ts.demux = [c ^ 1 if (c ^ 1) < columns else c for c in range(columns)]
    else:
        raise ValueError("unknown interleaver style %s" % style)


# DVB-T2 rotation angles in degrees, by bits a cell
T2_ANGLE_DEG = {2: 29.0, 4: 16.8, 6: 8.6, 8: float(np.degrees(np.arctan(1.0 / 16.0)))}


def basis_in_range(bits, basis):
    """The table check's bound: every lattice point inside signed 12 bits."""
    u1, u2, v1, v2 = basis
    side = 2 ** (bits // 2) - 1
    return side * (abs(u1) + abs(u2)) <= IQ_MAX and side * (abs(v1) + abs(v2)) <= IQ_MAX


def rotated_basis(bits, angle_deg, step=None):
    """Basis of square QAM at step A rotated by the angle, with A lowered
    until every point fits the table check's bound."""
    step = qam_step(bits) if step is None else step
    angle = np.radians(angle_deg)
    while step > 0:
        basis = (
            int(round(step * np.cos(angle))),
            int(round(-step * np.sin(angle))),
            int(round(step * np.sin(angle))),
            int(round(step * np.cos(angle))),
        )
        if basis_in_range(bits, basis):
            return basis
        step -= 1
    raise ValueError("no basis fits %d bits at %.2f degrees" % (bits, angle_deg))


def rotated_table_set(name, bits, shift, n, style="sequential", basis=None, angle_deg=None):
    """A class-2 table set from an explicit basis or a rotation angle
    (DVB-T2's angle for the size by default)."""
    if basis is None:
        basis = rotated_basis(bits, T2_ANGLE_DEG.get(bits, 0.0) if angle_deg is None else angle_deg)
    basis = tuple(int(value) for value in basis)
    if len(basis) != 4 or any(not -2048 <= value <= 2047 for value in basis):
        raise ValueError("rotated basis %s is not four signed 12-bit values" % (basis,))
    ts = TableSet(name, CLASS_ROTATED, bits, shift=shift, basis=basis)
    set_style(ts, n, style)
    return ts


def qam_axis_metrics(y, step, h):
    """Piecewise-linear metrics L[0..h-1] of one axis, per the datapath."""
    y = np.asarray(y, dtype=np.int64)
    out = [y]
    for n in range(1, h):
        out.append((step << (h - n)) - np.abs(out[-1]))
    return out


def rotated_levels(h):
    """The odd levels -(2**h - 1) .. 2**h - 1 of one lattice coordinate."""
    return np.arange(-(2**h - 1), 2**h, 2, dtype=np.int64)


def rotated_label_bits(h):
    """Gray bit n of every level, shape (h, 2**h), by the square QAM rule at step 1."""
    level = rotated_levels(h)
    out = [level < 0]
    for n in range(1, h):
        level = (1 << (h - n)) - np.abs(level)
        out.append(level < 0)
    return np.array(out, dtype=bool)


class RotatedMismatch(AssertionError):
    pass


def _rotated_terms(ts, i, q, w_i, w_q):
    u1, u2, v1, v2 = (int(value) for value in ts.basis)
    wi_i = w_i * i
    wq_q = w_q * q
    p = w_i * (u1 * u1) + w_q * (v1 * v1)
    r = w_i * (u2 * u2) + w_q * (v2 * v2)
    x = 2 * (w_i * (u1 * u2) + w_q * (v1 * v2))
    f = wi_i * u1 + wq_q * v1
    g = wi_i * u2 + wq_q * v2
    return p, r, x, f, g


def _line_minima(own, cross, other, linear, h):
    """Minimum over the odd coordinate t of t**2 * own + t * key for each
    line, where key = s * cross - 2 * linear for the line's coordinate s,
    found from the count of thresholds -4 j own that key lies below."""
    levels = rotated_levels(h)
    j = np.arange(-(2 ** (h - 1) - 1), 2 ** (h - 1), dtype=np.int64)
    thresholds = -4 * j[:, None] * own[None, :]
    minima = []
    for s in levels:
        key = s * cross - 2 * linear
        count = (key[None, :] < thresholds).sum(axis=0)
        t = -(2**h - 1) + 2 * count
        minima.append(s * s * other + t * t * own + t * key)
    return np.array(minima)


def rotated_raw_rows(ts, i, q, w_i, w_q):
    """Raw metrics of class 2 by row and column minima (E dropped)."""
    h = ts.bits // 2
    p, r, x, f, g = _rotated_terms(ts, i, q, w_i, w_q)
    # row a: own term a**2 P - 2aF, convex in e with R
    rows = _line_minima(r, x, p, g, h) - 2 * rotated_levels(h)[:, None] * f[None, :]
    # column e: own term e**2 R - 2eG, convex in a with P
    columns = _line_minima(p, x, r, f, h) - 2 * rotated_levels(h)[:, None] * g[None, :]
    gray = rotated_label_bits(h)
    raw = np.zeros((len(i), ts.bits), dtype=np.int64)
    for n in range(h):
        raw[:, 2 * n] = rows[gray[n]].min(axis=0) - rows[~gray[n]].min(axis=0)
        raw[:, 2 * n + 1] = columns[gray[n]].min(axis=0) - columns[~gray[n]].min(axis=0)
    return raw


def rotated_raw_points(ts, i, q, w_i, w_q):
    """Raw metrics of class 2 from every point's full metric."""
    h = ts.bits // 2
    u1, u2, v1, v2 = (int(value) for value in ts.basis)
    levels = rotated_levels(h)
    gray = rotated_label_bits(h)
    a = np.repeat(levels, len(levels))
    e = np.tile(levels, len(levels))
    point_i = a * u1 + e * u2
    point_q = a * v1 + e * v2
    raw = np.zeros((len(i), ts.bits), dtype=np.int64)
    chunk = max(1, 2**20 // len(a))
    for start in range(0, len(i), chunk):
        part = slice(start, start + chunk)
        d_i = i[part, None] - point_i[None, :]
        d_q = q[part, None] - point_q[None, :]
        metric = w_i[part, None] * d_i * d_i + w_q[part, None] * d_q * d_q
        for n in range(h):
            for k, coordinate in ((2 * n, np.repeat(gray[n], len(levels))), (2 * n + 1, np.tile(gray[n], len(levels)))):
                raw[part, k] = metric[:, coordinate].min(axis=1) - metric[:, ~coordinate].min(axis=1)
    return raw


def rotated_raw_metrics(ts, i, q, w_i, w_q):
    """Raw metrics of class 2, shape (cells, bits), from paired cells.

    Both methods run, and a difference in any bit raises RotatedMismatch.
    """
    i = np.asarray(i, dtype=np.int64)
    q = np.asarray(q, dtype=np.int64)
    w_i = np.broadcast_to(np.asarray(w_i, dtype=np.int64), i.shape)
    w_q = np.broadcast_to(np.asarray(w_q, dtype=np.int64), i.shape)
    if ts.bits not in ROTATED_BITS:
        raise ValueError("rotated square QAM with %d bits a cell" % ts.bits)
    by_rows = rotated_raw_rows(ts, i, q, w_i, w_q)
    by_points = rotated_raw_points(ts, i, q, w_i, w_q)
    if not np.array_equal(by_rows, by_points):
        cell, bit = np.argwhere(by_rows != by_points)[0]
        raise RotatedMismatch(
            "class 2 cell %d bit %d: rows %d, points %d (I %d Q %d wI %d wQ %d basis %s)"
            % (cell, bit, by_rows[cell, bit], by_points[cell, bit], i[cell], q[cell], w_i[cell], w_q[cell], ts.basis)
        )
    return by_points


def raw_metrics(ts, i, q, csi=None, csi_q=None):
    """Raw metrics, shape (cells, bits). Class 2 takes the paired weights
    (csi for I, csi_q for Q)."""
    i = np.asarray(i, dtype=np.int64)
    q = np.asarray(q, dtype=np.int64)
    if ts.cls == CLASS_ROTATED:
        return rotated_raw_metrics(ts, i, q, csi, csi if csi_q is None else csi_q)
    if ts.cls == CLASS_SEARCH:
        pi = np.array([p[0] for p in ts.points], dtype=np.int64)
        pq = np.array([p[1] for p in ts.points], dtype=np.int64)
        labels = np.array([p[2] for p in ts.points], dtype=np.int64)
        d = (i[:, None] - pi[None, :]) ** 2 + (q[:, None] - pq[None, :]) ** 2
        raw = np.zeros((len(i), ts.bits), dtype=np.int64)
        for k in range(ts.bits):
            zero = ((labels >> k) & 1) == 0
            m0 = d[:, zero].min(axis=1) if zero.any() else np.full(len(i), METRIC_NONE)
            m1 = d[:, ~zero].min(axis=1) if (~zero).any() else np.full(len(i), METRIC_NONE)
            raw[:, k] = m1 - m0
        return raw
    h = ts.bits // 2
    metrics_i = qam_axis_metrics(i, ts.step, h)
    metrics_q = qam_axis_metrics(q, ts.step, h)
    raw = np.zeros((len(i), ts.bits), dtype=np.int64)
    for n in range(h):
        raw[:, 2 * n] = metrics_i[n]
        raw[:, 2 * n + 1] = metrics_q[n]
    return raw


def round_and_saturate(raw, w, shift):
    """p = raw * w, rounding half away from zero and symmetric saturation."""
    p = raw * np.asarray(w, dtype=np.int64)[:, None]
    magnitude = np.abs(p)
    if shift >= 1:
        r = (magnitude + (1 << (shift - 1))) >> shift
    else:
        r = magnitude
    return (np.sign(p) * np.minimum(r, LLR_MAX)).astype(np.int8)


def weigh(raw, csi, noise_scale, shift):
    """Weighting of classes 0 and 1, then the common rounding and saturation."""
    w = (np.asarray(csi, dtype=np.int64) * int(noise_scale)) >> 8
    return round_and_saturate(raw, w, shift)


def demap(ts, i, q, csi, noise_scale, csi_q=None):
    """LLRs, shape (cells, bits), of cells as the demapper takes them. For
    class 2 the cells are paired already and csi_q is the Q weight."""
    raw = raw_metrics(ts, i, q, csi, csi_q)
    if ts.cls == CLASS_ROTATED:
        # the weights act inside the metric, so only the noise scale is left
        return round_and_saturate(raw, np.full(len(raw), int(noise_scale), dtype=np.int64), ts.shift)
    return weigh(raw, csi, noise_scale, ts.shift)


def labelled_points(ts):
    """(I, Q) of every label value, for the transmitter."""
    if ts.cls == CLASS_SEARCH:
        table = {}
        for i, q, label in ts.points:
            table[label] = (i, q)
        return table
    if ts.cls == CLASS_ROTATED:
        h = ts.bits // 2
        u1, u2, v1, v2 = ts.basis
        levels = rotated_levels(h)
        gray = rotated_label_bits(h)
        table = {}
        for x, a in enumerate(levels):
            for y, e in enumerate(levels):
                label = 0
                for n in range(h):
                    label |= int(gray[n, x]) << (2 * n)
                    label |= int(gray[n, y]) << (2 * n + 1)
                table[label] = (int(a * u1 + e * u2), int(a * v1 + e * v2))
        return table
    h = ts.bits // 2
    levels = [(2 * u - (2**h - 1)) * ts.step for u in range(2**h)]
    axis_bits = {}
    for level in levels:
        metrics = qam_axis_metrics(np.array([level]), ts.step, h)
        axis_bits[level] = [0 if m[0] > 0 else 1 for m in metrics]
    table = {}
    for li in levels:
        for lq in levels:
            label = 0
            for n in range(h):
                label |= axis_bits[li][n] << (2 * n)
                label |= axis_bits[lq][n] << (2 * n + 1)
            table[label] = (li, lq)
    return table


def modulate(ts, bits):
    """Cell bits, shape (cells, b), to noiseless (I, Q)."""
    table = labelled_points(ts)
    lut_i = np.zeros(2**ts.bits, dtype=np.int64)
    lut_q = np.zeros(2**ts.bits, dtype=np.int64)
    for label, (i, q) in table.items():
        lut_i[label] = i
        lut_q[label] = q
    labels = (bits.astype(np.int64) << np.arange(ts.bits)[None, :]).sum(axis=1)
    return lut_i[labels], lut_q[labels]


def energy(ts):
    table = labelled_points(ts)
    values = np.array(list(table.values()), dtype=np.float64)
    return float((values**2).sum(axis=1).mean())


def metric_gain(ts):
    """Raw metric per unit of max-log LLR times 2 sigma^2, per class. Class
    2 counts as 256, because its raw metric carries the weight that the
    other classes apply as csi / 256 after it."""
    if ts.cls == CLASS_ROTATED:
        return 256.0
    return 1.0 if ts.cls == CLASS_SEARCH else 1.0 / (4.0 * ts.step)


def noise_setting(ts, sigma, csi=255, scale=3.0):
    """Noise scale for a per-axis noise sigma, so that one LLR step is
    1 / scale of a max-log LLR unit."""
    target = scale / (2.0 * sigma * sigma) / metric_gain(ts)
    value = target * (2**ts.shift) * 256.0 / csi
    return int(min(max(round(value), 1), 0xFFFF))


def choose_shift(ts, sigma, csi=255, scale=3.0):
    """Largest shift whose noise scale still fits 16 bits."""
    target = scale / (2.0 * sigma * sigma) / metric_gain(ts)
    for shift in range(63, -1, -1):
        if target * (2**shift) * 256.0 / csi <= 0xFFFF * 0.75:
            return shift
    return 0
