#!/usr/bin/env python3
"""Demapper and bit deinterleaver reference for the input datapath bench, from doc/datapath.rst."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
from mgzmodel import demap as model_demap  # noqa: E402

N_NORMAL = 64800
N_SHORT = 16200
CIRC = 360
CHUNK = 24
LLR_MAX = 31
DIST_NONE = (1 << 27) - 1

BEAT_HDR, BEAT_TBL, BEAT_CELL, BEAT_ABORT = 0, 1, 2, 3
END_OK, END_ABORT, END_ERROR = 1, 2, 3
ERR_NONE, ERR_TABLE, ERR_CELL_READ, ERR_CELL_COUNT, ERR_CODE_INVALID = 0, 1, 2, 3, 4


# constellations

def psk_points(count, radius, phase=0.0):
    angles = phase + 2 * np.pi * np.arange(count) / count
    return np.round(radius * np.cos(angles)), np.round(radius * np.sin(angles))


def gray(values):
    return values ^ (values >> 1)


def search_set(name, rng):
    if name == "qpsk":
        pi = np.array([700, -700, 700, -700])
        pq = np.array([700, 700, -700, -700])
        labels = np.array([0, 1, 2, 3])
    elif name == "8psk":
        pi, pq = psk_points(8, 1000)
        labels = gray(np.arange(8))
    elif name == "16apsk":
        i1, q1 = psk_points(4, 400, np.pi / 4)
        i2, q2 = psk_points(12, 1100, np.pi / 12)
        pi, pq = np.concatenate([i1, i2]), np.concatenate([q1, q2])
        labels = rng.permutation(16)
    elif name == "32apsk":
        i1, q1 = psk_points(4, 300, np.pi / 4)
        i2, q2 = psk_points(12, 800, np.pi / 12)
        i3, q3 = psk_points(16, 1400)
        pi, pq = np.concatenate([i1, i2, i3]), np.concatenate([q1, q2, q3])
        labels = rng.permutation(32)
    else:
        raise ValueError(name)
    bits = {"qpsk": 2, "8psk": 3, "16apsk": 4, "32apsk": 5}[name]
    return bits, pi.astype(np.int64), pq.astype(np.int64), np.asarray(labels, dtype=np.int64)


# demapper, doc/datapath.rst "Demapper"

def demap_search(ci, cq, pi, pq, labels, npoints, bits):
    di = ci[:, None] - pi[None, :npoints]
    dq = cq[:, None] - pq[None, :npoints]
    dist = di * di + dq * dq
    raw = np.zeros((len(ci), bits), dtype=np.int64)
    for k in range(bits):
        bit = (labels[:npoints] >> k) & 1
        m0 = np.where(bit == 0, dist, DIST_NONE).min(axis=1) if np.any(bit == 0) else np.full(len(ci), DIST_NONE)
        m1 = np.where(bit == 1, dist, DIST_NONE).min(axis=1) if np.any(bit == 1) else np.full(len(ci), DIST_NONE)
        raw[:, k] = m1 - m0
    return raw


def qam_axis(y, step, h):
    levels = [y]
    for n in range(1, h):
        levels.append((step << (h - n)) - np.abs(levels[-1]))
    return levels


def demap_qam(ci, cq, step, bits):
    h = bits // 2
    li = qam_axis(ci, step, h)
    lq = qam_axis(cq, step, h)
    raw = np.zeros((len(ci), bits), dtype=np.int64)
    for n in range(h):
        raw[:, 2 * n] = li[n]
        raw[:, 2 * n + 1] = lq[n]
    return raw


def odd_levels(h):
    return np.arange(-(2 ** h - 1), 2 ** h, 2, dtype=np.int64)


def rotated_gray(v, h):
    """Label bits g_n(v), n = 0 .. h-1, of odd levels v (square QAM at step 1)."""
    level = np.asarray(v, dtype=np.int64)
    bits = [(level < 0).astype(np.int64)]
    for n in range(1, h):
        level = (1 << (h - n)) - np.abs(level)
        bits.append((level < 0).astype(np.int64))
    return bits


def basis_in_range(basis, bits):
    u1, u2, v1, v2 = basis
    reach = 2 ** (bits // 2) - 1
    return reach * (abs(u1) + abs(u2)) <= 2047 and reach * (abs(v1) + abs(v2)) <= 2047


def demap_rotated(ci, cq, wi, wq, basis, bits):
    """Every point's full metric, then the minima of each label bit."""
    u1, u2, v1, v2 = basis
    h = bits // 2
    a = np.repeat(odd_levels(h), 2 ** h)
    e = np.tile(odd_levels(h), 2 ** h)
    si = a * u1 + e * u2
    sq = a * v1 + e * v2
    di = ci[:, None] - si[None, :]
    dq = cq[:, None] - sq[None, :]
    metric = wi[:, None] * di * di + wq[:, None] * dq * dq
    ga = rotated_gray(a, h)
    ge = rotated_gray(e, h)
    raw = np.zeros((len(ci), bits), dtype=np.int64)
    for n in range(h):
        for k, label in ((2 * n, ga[n]), (2 * n + 1, ge[n])):
            m0 = metric[:, label == 0].min(axis=1)
            m1 = metric[:, label == 1].min(axis=1)
            raw[:, k] = m1 - m0
    return raw


def weigh(raw, w, shift):
    p = raw * w[:, None]
    mag = np.abs(p)
    if shift >= 1:
        r = (mag + (1 << (shift - 1))) >> shift
    else:
        r = mag
    return np.sign(p) * np.minimum(r, LLR_MAX)


# deinterleaver, doc/datapath.rst "Bit deinterleaver"

def positions(n_bits, k_bits, reorder, bits, mode=0, columns=1, twists=None, demux=None):
    """Codeword index of every demapper output, in arrival order."""
    if mode == 0:
        i = np.arange(n_bits, dtype=np.int64)
    else:
        rows = n_bits // columns
        per_row = columns // bits
        cell = np.arange(n_bits // bits, dtype=np.int64)
        r = cell // per_row
        e = (cell % per_row)[:, None] * bits + np.arange(bits)[None, :]
        col = np.asarray(demux, dtype=np.int64)[e]
        twist = np.asarray(twists, dtype=np.int64)[col]
        i = (col * rows + (r[:, None] - twist) % rows).reshape(-1)
    if reorder:
        q = (n_bits - k_bits) // CIRC
        j = i - k_bits
        parity = i >= k_bits
        i = np.where(parity, k_bits + (j % q) * CIRC + j // q, i)
    return i


# packing

def hdr_payload(subslot, is_short, k_groups, noise_scale, stream):
    return subslot | (is_short << 5) | (k_groups << 6) | (noise_scale << 14) | (stream << 30)


def beat_word(lane, kind, last, payload):
    return (lane << 43) | (kind << 41) | (last << 40) | payload


def llr_beat_word(lane, kind, last, payload):
    return (lane << 75) | (kind << 73) | (last << 72) | payload


# table set words, doc/interface.rst "Table sets"

COLUMN_WORDS = 24


def ilv_words(words, n, mode, reorder, columns, rows, twists, demux, spare):
    """ILV, ROWS and the column words. ROWS is N / COLUMNS unless given, and
    spare sets column words past COLUMNS, by column."""
    if rows is None:
        rows = n // columns if columns else 0
    assert 0 <= columns < 32 and 0 <= rows < 1 << 16, "ILV field out of its bits"
    words[2] = mode | (int(reorder) << 4) | (columns << 8)
    words[3] = int(rows)
    for c in range(min(columns, COLUMN_WORDS)):
        assert 0 <= twists[c] < 1 << 16 and 0 <= demux[c] < 32, "column field out of its bits"
        words[40 + c] = int(twists[c]) | (int(demux[c]) << 16)
    for c, word in (spare or {}).items():
        assert columns <= c < COLUMN_WORDS
        words[40 + c] = int(word)


def signed12(value):
    value &= 0xFFF
    return value - (1 << 12) if value & 0x800 else value


def table_basis(words):
    return (signed12(words[4]), signed12(words[4] >> 12),
            signed12(words[5]), signed12(words[5] >> 12))


class Frame:
    payload_free = False

    def __init__(self, rng, lane, subslot, modulation, is_short, k_groups, reorder,
                 cells=None, abort_at=None, mode=0, columns=1, twists=None, demux=None,
                 abort_code=ERR_NONE, stray_basis=False, rows=None, spare=None,
                 table_bits=None, table_class=None):
        assert 0 <= k_groups < 1 << 8, "K_GROUPS out of its bits"
        self.lane = lane
        self.subslot = subslot
        self.is_short = is_short
        self.k_groups = k_groups
        self.reorder = reorder
        self.abort_at = abort_at
        self.abort_code = abort_code
        self.n = N_SHORT if is_short else N_NORMAL
        self.k = k_groups * CIRC
        words = [0] * 64
        step = 0
        if modulation.startswith("qam"):
            bits = {"qam16": 4, "qam64": 6, "qam256": 8, "qam1024": 10, "qam4096": 12}[modulation]
            step = {4: 600, 6: 280, 8: 130, 10: 64, 12: 31}[bits]
            mod_class = 1
            npoints = 0
            h = bits // 2
            levels = (2 * np.arange(2 ** h) - (2 ** h - 1)) * step
            pi = pq = labels = None
        else:
            bits, pi, pq, labels = search_set(modulation, rng)
            npoints = len(pi)
            mod_class = 0
        # a BITS or CLASS written outside the rules leaves the demapper's
        # llrs undefined, so only the ends of the frame's beats are checked
        if table_bits is not None or table_class is not None:
            self.payload_free = True
            bits = bits if table_bits is None else table_bits
        self.bits = bits
        self.mod_class = mod_class
        self.mode = mode
        self.columns = columns
        self.twists = list(twists) if twists is not None else [0] * columns
        self.demux = list(demux) if demux is not None else list(range(columns))
        ncells = self.n // bits if cells is None else cells
        # noisy cells around the constellation, with a few range corners
        if mod_class == 1:
            ci = rng.choice(levels, ncells) + rng.normal(0, step * 0.6, ncells)
            cq = rng.choice(levels, ncells) + rng.normal(0, step * 0.6, ncells)
        else:
            pick = rng.integers(0, npoints, ncells)
            ci = pi[pick] + rng.normal(0, 250, ncells)
            cq = pq[pick] + rng.normal(0, 250, ncells)
        ci = np.clip(np.round(ci), -2048, 2047).astype(np.int64)
        cq = np.clip(np.round(cq), -2048, 2047).astype(np.int64)
        corners = [-2048, 2047, 0, -1]
        for c in range(min(8, ncells)):
            ci[c] = corners[c % 4]
            cq[c] = corners[(c // 2) % 4]
        csi = rng.integers(0, 256, ncells)
        csi[:4] = [255, 0, 1, 128][: min(4, ncells)]
        noise_scale = int(rng.integers(200, 3000))
        if mod_class == 1:
            raw = demap_qam(ci, cq, step, bits)
        else:
            raw = demap_search(ci, cq, pi, pq, labels, npoints, bits)
        # output shift chosen so that the llrs spread over the 6-bit range
        w = (csi * noise_scale) >> 8
        typical = np.median(np.abs(raw * w[:, None])) + 1
        shift = int(max(0, min(63, np.round(np.log2(typical / 8.0)))))
        self.llrs = weigh(raw, (csi * noise_scale) >> 8, shift)

        written_class = mod_class if table_class is None else table_class
        words[0] = written_class | (bits << 4) | (npoints << 8) | (shift << 16)
        words[1] = step
        ilv_words(words, self.n, mode, reorder, columns, rows, self.twists, self.demux, spare)
        if mod_class == 0:
            for j in range(npoints):
                words[8 + j] = (int(pi[j]) & 0xFFF) | ((int(pq[j]) & 0xFFF) << 12) | (int(labels[j]) << 24)
        for j in range(npoints, 32):
            words[8 + j] = int(rng.integers(0, 1 << 29))
        # a rotated basis left in the table set, which these classes ignore
        if stray_basis:
            words[4] = int(rng.integers(0, 1 << 24))
            words[5] = int(rng.integers(0, 1 << 24))
        self.words = words
        self.header = hdr_payload(subslot, is_short, k_groups, noise_scale, int(rng.integers(0, 8)))
        self.cell_payloads = (ci & 0xFFF) | ((cq & 0xFFF) << 12) | (csi << 24) | (csi << 32)
        self.table_ok = self.served()

    def served(self):
        """The table sets that doc/interface.rst lists as served by the bit
        deinterleaver, judged on the fields as written in the table words."""
        words = self.words
        mod_class, bits = words[0] & 0x3, (words[0] >> 4) & 0xF
        mode, reorder, columns = words[2] & 0x3, (words[2] >> 4) & 0x1, (words[2] >> 8) & 0x1F
        rows = words[3] & 0xFFFF
        groups = self.n // CIRC
        q = groups - self.k_groups
        if mod_class == 0:
            ok = 2 <= bits <= 5
        elif mod_class == 1:
            ok = 2 <= bits <= 12 and bits % 2 == 0
        elif mod_class == 2:
            ok = (self.lane == 0 and bits in (2, 4, 6, 8)
                  and basis_in_range(table_basis(words), bits))
        else:
            ok = False
        ok = ok and self.k_groups < groups
        if mode == 0:
            return ok and (not reorder or bits <= q <= 135)
        if mode != 1:
            return False
        # ROWS in all of its 16 bits, and only the set's own column words
        if not (columns in (bits, 2 * bits) and columns <= COLUMN_WORDS
                and rows * columns == self.n):
            return False
        twists = [words[40 + c] & 0xFFFF for c in range(columns)]
        demux = [(words[40 + c] >> 16) & 0x1F for c in range(columns)]
        ok = ok and all(t < rows for t in twists) and sorted(demux) == list(range(columns))
        if reorder:
            parity_columns = [c for c in range(columns) if (c + 1) * rows > self.k]
            ok = (ok and len(parity_columns) <= 2 and q <= 72
                  and all(twists[c] == 0 for c in parity_columns))
        return ok

    def beats(self):
        out = [beat_word(self.lane, BEAT_HDR, 0, self.header)]
        expect = [llr_beat_word(self.lane, BEAT_HDR, 0, self.header)]
        for a, d in enumerate(self.words):
            payload = (a << 32) | d
            out.append(beat_word(self.lane, BEAT_TBL, 0, payload))
            expect.append(llr_beat_word(self.lane, BEAT_TBL, 0, payload))
        sent = len(self.cell_payloads) if self.abort_at is None else self.abort_at
        for c in range(sent):
            last = int(self.abort_at is None and c == len(self.cell_payloads) - 1)
            out.append(beat_word(self.lane, BEAT_CELL, last, int(self.cell_payloads[c])))
            payload = 0
            for k in range(self.bits):
                payload |= (int(self.llrs[c, k]) & 0x3F) << (6 * k)
            expect.append(llr_beat_word(self.lane, BEAT_CELL, last, payload)
                          | (int(self.payload_free) << 76))
        if self.abort_at is not None:
            out.append(beat_word(self.lane, BEAT_ABORT, 0, self.abort_code))
            expect.append(llr_beat_word(self.lane, BEAT_ABORT, 0, self.abort_code))
        return out, expect

    def end(self):
        """End marker kind, error code and whether the table error cause is raised."""
        if self.abort_at is not None:
            if self.abort_code == ERR_NONE:
                return END_ABORT, ERR_NONE, False
            return END_ERROR, self.abort_code, False
        if not self.table_ok:
            return END_ERROR, ERR_TABLE, True
        # a frame whose cells do not fill N positions ends in error, without the table cause
        if len(self.cell_payloads) * self.bits != self.n:
            return END_ERROR, ERR_CELL_COUNT, False
        return END_OK, ERR_NONE, False

    def chunks(self):
        if not self.table_ok:
            return []
        flat = self.llrs.reshape(-1)[: self.n]
        pos = positions(self.n, self.k, self.reorder, self.bits, self.mode, self.columns,
                        self.twists, self.demux)
        assert len(np.unique(pos)) == self.n, "interleaver is not a permutation"
        word = np.zeros(self.n, dtype=np.int64)
        word[pos[: len(flat)]] = flat
        out = []
        for chunk_index in range(self.n // CHUNK):
            group, chunk = divmod(chunk_index, CIRC // CHUNK)
            data = 0
            for lane in range(CHUNK):
                data |= (int(word[chunk_index * CHUNK + lane]) & 0x3F) << (6 * lane)
            out.append((self.subslot << 156) | (group << 148) | (chunk << 144) | data)
        return out


ROTATED_BITS = {"rqpsk": 2, "rqam16": 4, "rqam64": 6, "rqam256": 8}

# DVB-T2 rotation angles in degrees
ROTATION_ANGLE = {2: 29.0, 4: 16.8, 6: 8.6, 8: np.degrees(np.arctan(1 / 16))}


def basis_limit(bits):
    return 2047 // (2 ** (bits // 2) - 1)


def rotation_basis(bits, fill=1.0):
    angle = np.radians(ROTATION_ANGLE[bits])
    scale = fill * basis_limit(bits) / (np.cos(angle) + np.sin(angle))
    while True:
        c, s = int(round(scale * np.cos(angle))), int(round(scale * np.sin(angle)))
        basis = (c, -s, s, c)
        if basis_in_range(basis, bits):
            return basis
        scale -= 1


def split_sum(rng, total):
    first = int(rng.integers(0, total + 1))
    signs = rng.choice([-1, 1], 2)
    return int(signs[0] * first), int(signs[1] * (total - first))


def limit_basis(rng, bits):
    """A basis at the range limit on both components."""
    limit = basis_limit(bits)
    return split_sum(rng, limit) + split_sum(rng, limit)


def random_basis(rng, bits):
    limit = basis_limit(bits)
    return (split_sum(rng, int(rng.integers(0, limit + 1)))
            + split_sum(rng, int(rng.integers(0, limit + 1))))


def outside_basis(rng, bits, component):
    """One step beyond the limit on the I (0) or Q (1) component."""
    basis = list(limit_basis(rng, bits))
    u, v = 2 * component, 2 * component + 1
    basis[u], basis[v] = split_sum(rng, basis_limit(bits) + 1)
    return tuple(basis)


class RotatedFrame(Frame):
    """A class 2 frame; bits and basis may break the table rules on purpose."""

    def __init__(self, rng, lane, subslot, modulation, is_short, k_groups, reorder, basis,
                 bits=None, cells=None, abort_at=None, mode=0, columns=1, twists=None,
                 demux=None, abort_code=ERR_NONE, noise_scale=None, shift=None,
                 weight_top=255, rows=None, spare=None):
        self.lane = lane
        self.subslot = subslot
        self.is_short = is_short
        self.k_groups = k_groups
        self.reorder = reorder
        self.abort_at = abort_at
        self.abort_code = abort_code
        self.n = N_SHORT if is_short else N_NORMAL
        self.k = k_groups * CIRC
        self.bits = ROTATED_BITS[modulation] if bits is None else bits
        self.mod_class = 2
        self.basis = tuple(int(b) for b in basis)
        self.mode = mode
        self.columns = columns
        self.twists = list(twists) if twists is not None else [0] * columns
        self.demux = list(demux) if demux is not None else list(range(columns))
        ncells = self.n // self.bits if cells is None else cells

        # cells around random points, a share spread over the whole range
        h = ROTATED_BITS[modulation] // 2
        u1, u2, v1, v2 = self.basis
        a = rng.choice(odd_levels(h), ncells)
        e = rng.choice(odd_levels(h), ncells)
        sigma = 0.2 * (abs(u1) + abs(u2) + abs(v1) + abs(v2)) + 1
        ci = a * u1 + e * u2 + rng.normal(0, sigma, ncells)
        cq = a * v1 + e * v2 + rng.normal(0, sigma, ncells)
        spread = rng.random(ncells) < 0.15
        ci[spread] = rng.integers(-2048, 2048, spread.sum())
        cq[spread] = rng.integers(-2048, 2048, spread.sum())
        ci = np.clip(np.round(ci), -2048, 2047).astype(np.int64)
        cq = np.clip(np.round(cq), -2048, 2047).astype(np.int64)

        # independent weights, each zero or full on a share of the cells
        wi = rng.integers(0, weight_top + 1, ncells)
        wq = rng.integers(0, weight_top + 1, ncells)
        wi[rng.random(ncells) < 0.1] = 0
        wq[rng.random(ncells) < 0.1] = 0
        wi[rng.random(ncells) < 0.05] = 255
        wq[rng.random(ncells) < 0.05] = 255

        # range corners with full and zero weights, full weights first
        corners = [(i, q, w, x) for w, x in ((255, 255), (0, 255), (255, 0), (0, 0))
                   for i in (-2048, 2047) for q in (2047, -2048)]
        for c, (i, q, w, x) in enumerate(corners[: min(len(corners), ncells)]):
            ci[c], cq[c], wi[c], wq[c] = i, q, w, x

        self.noise_scale = int(rng.integers(1, 65536)) if noise_scale is None else noise_scale
        rule_ok = self.bits in (2, 4, 6, 8) and basis_in_range(self.basis, self.bits)
        # a satellite lane or table set outside the class's rules leaves the
        # llrs undefined, and the frame ends with TABLE
        self.payload_free = not (rule_ok and lane == 0)
        if rule_ok:
            raw = demap_rotated(ci, cq, wi, wq, self.basis, self.bits)
        else:
            raw = np.zeros((ncells, self.bits), dtype=np.int64)
        weight = np.full(ncells, self.noise_scale, dtype=np.int64)
        # ties leave many metrics at zero, so the shift follows the others
        if shift is None:
            magnitudes = np.abs(raw[raw != 0] * self.noise_scale)
            typical = (np.median(magnitudes) if magnitudes.size else 0) + 1
            shift = int(max(0, min(63, np.round(np.log2(typical / 8.0)))))
        self.shift = shift
        self.raw = raw
        self.llrs = weigh(raw, weight, shift)
        if rule_ok:
            self.raw, self.llrs = model_rotated(ci, cq, wi, wq, self.basis, self.bits,
                                                self.noise_scale, shift, raw, self.llrs)

        # POINTS and STEP are not used by the class and carry random values
        words = [0] * 64
        words[0] = 2 | (self.bits << 4) | (int(rng.integers(1, 33)) << 8) | (shift << 16)
        words[1] = int(rng.integers(0, 1 << 12))
        words[4] = (u1 & 0xFFF) | ((u2 & 0xFFF) << 12)
        words[5] = (v1 & 0xFFF) | ((v2 & 0xFFF) << 12)
        for j in range(32):
            words[8 + j] = int(rng.integers(0, 1 << 29))
        ilv_words(words, self.n, mode, reorder, columns, rows, self.twists, self.demux, spare)
        self.words = words
        self.header = hdr_payload(subslot, is_short, k_groups, self.noise_scale,
                                  int(rng.integers(0, 8)))
        self.cell_payloads = (ci & 0xFFF) | ((cq & 0xFFF) << 12) | (wi << 24) | (wq << 32)
        self.table_ok = self.served()


def model_rotated(ci, cq, wi, wq, basis, bits, noise_scale, shift, raw, llrs):
    """The model's class 2 llrs, after its raw metrics and llrs are found equal
    to the enumeration here on every cell."""
    ts = model_demap.TableSet("inpath", model_demap.CLASS_ROTATED, bits, shift=shift, basis=basis)
    model_raw = model_demap.rotated_raw_metrics(ts, ci, cq, wi, wq)
    model_llrs = model_demap.demap(ts, ci, cq, wi, noise_scale, csi_q=wq).astype(np.int64)
    for name, ours, theirs in (("raw metric", raw, model_raw), ("llr", llrs, model_llrs)):
        if not np.array_equal(ours, theirs):
            cell, bit = np.argwhere(ours != theirs)[0]
            raise AssertionError(
                f"class 2 {name} of cell {cell} bit {bit}: enumeration {ours[cell, bit]}, "
                f"model {theirs[cell, bit]} (I {ci[cell]} Q {cq[cell]} wI {wi[cell]} "
                f"wQ {wq[cell]} basis {basis})")
    return np.asarray(model_raw, dtype=np.int64), model_llrs


def singular_basis(bits, sign, column):
    """Both components on one lattice axis at the range limit, so that a
    corner cell lies far from the points at the other end on both components,
    and the other axis's bits tie at zero."""
    limit = sign * basis_limit(bits)
    return (0, limit, 0, limit) if column else (limit, 0, limit, 0)


def small_basis(rng, bits):
    """A nonsingular basis of a few units, whose cells near the points keep
    raw metrics below the clamp at low weights and scales, even at shift 0."""
    while True:
        basis = tuple(int(b) for b in rng.integers(-3, 4, 4))
        u1, u2, v1, v2 = basis
        if u1 * v2 - u2 * v1 != 0 and basis_in_range(basis, bits):
            return basis


def reach(frame):
    """Weighting figures of a served class 2 frame, from the model's raw
    metrics: llrs clamped at +31 and -31, nonzero llrs below the clamp,
    nonzero products rounded to zero, zero products and the largest product."""
    p = frame.raw * frame.noise_scale
    mag = np.abs(p)
    s = frame.shift
    r = (mag + (1 << (s - 1))) >> s if s >= 1 else mag
    return {
        "clamp_pos": int(((r > LLR_MAX) & (p > 0)).sum()),
        "clamp_neg": int(((r > LLR_MAX) & (p < 0)).sum()),
        "below": int(((r >= 1) & (r < LLR_MAX)).sum()),
        "rounded": int(((p != 0) & (r == 0)).sum()),
        "zero": int((p == 0).sum()),
        "top_bits": int(mag.max()).bit_length(),
        "raw_bits": int(np.abs(frame.raw).max()).bit_length(),
    }


def check_reach(name, frames):
    """Stops the scenario unless its frames reach the weighting cases they
    exist for, so that it never passes on frames that miss them."""
    rotated = [fr for fr in frames if fr.mod_class == 2]
    if not all(fr.table_ok for fr in rotated):
        raise AssertionError(f"{name}: a rotated frame is refused")
    figures = [reach(fr) for fr in rotated]
    for fr, fig in zip(rotated, figures):
        print(f"reach subslot {fr.subslot} bits {fr.bits} shift {fr.shift} scale {fr.noise_scale} "
              f"basis {fr.basis}: " + " ".join(f"{k} {v}" for k, v in fig.items()))
    sizes = set(ROTATED_BITS.values())

    def need(condition, what):
        if not condition:
            raise AssertionError(f"{name}: {what}")

    for fr, fig in zip(rotated, figures):
        frame = f"subslot {fr.subslot}"
        if fr.shift == 0:
            need(fig["clamp_pos"] > 0 and fig["clamp_neg"] > 0, f"{frame} clamps no llr at one end")
            need(fig["zero"] > 0, f"{frame} has no zero product")
        if fr.shift == 0 and fr.noise_scale < LLR_MAX:
            need(fig["below"] >= 100, f"{frame} has few llrs below the clamp at shift 0")
        if fr.shift == 63:
            need(fig["rounded"] > 0 and fig["below"] == 0, f"{frame} rounds no product to zero")
            need(fig["top_bits"] >= 47, f"{frame} has no product of 47 bits or more")
    if name == "rot_shift_ends":
        for s in (0, 63):
            need({fr.bits for fr in rotated if fr.shift == s} == sizes, f"a size misses shift {s}")
        need(any(fig["top_bits"] >= 49 for fig in figures), "no product reaches 49 bits")
    elif name == "rot_scale_max":
        need(all(fr.noise_scale == 0xFFFF for fr in rotated), "a frame below the largest scale")
        for bits in sizes:
            own = [fig for fr, fig in zip(rotated, figures) if fr.bits == bits]
            need(len(own) >= 2, f"fewer than two frames of {bits} bits")
            need(any(fig["below"] > 0 and fig["clamp_pos"] > 0 and fig["clamp_neg"] > 0
                     for fig in own), f"no {bits}-bit frame both clamps and keeps llrs")
        need(any(fig["raw_bits"] >= 33 for fig in figures), "no raw metric reaches 33 bits")


def one_twist(rng, columns, twist):
    """No twist but one, on a random column."""
    twists = [0] * columns
    twists[int(rng.integers(0, columns))] = twist
    return twists


def swap_demux(rng, columns, old, new):
    """A random DEMUX list with entry old written as new."""
    demux = [int(d) for d in rng.permutation(columns)]
    demux[demux.index(old)] = new
    return demux


def interleave(rng, per_lane, lane_share):
    merged_beats, cursor = [], [0, 0]
    total = sum(len(b) for b in per_lane)
    while len(merged_beats) < total:
        choices = [l for l in (0, 1) if cursor[l] < len(per_lane[l])]
        if len(choices) == 2:
            lane = 1 if rng.random() < lane_share else 0
        else:
            lane = choices[0]
        merged_beats.append(per_lane[lane][cursor[lane]])
        cursor[lane] += 1
    return merged_beats


def lane_order(name, rng, frames, beats):
    """The beats of every frame, both lanes, in the order the driver sends them."""
    if name != "abort_behind_drain_lanes":
        per_lane = [[], []]
        for fr, own in zip(frames, beats):
            per_lane[fr.lane] += own
        return interleave(rng, per_lane, 0.5)
    # the lanes' Q = 135 frames side by side, the memory lane's ending first;
    # each lane then sends its first two aborted frames at full rate, so that
    # the second closes 132 beats after the band, while the band drains
    memory_band, satellite_band = beats[0], beats[1]
    merged = interleave(rng, [memory_band[:-50], satellite_band[:-170]], 0.5)
    merged += memory_band[-50:] + beats[2] + beats[3]
    merged += satellite_band[-170:] + beats[6] + beats[7]
    return merged + interleave(rng, [beats[4] + beats[5], beats[8] + beats[9] + beats[10]], 0.5)


def scenario(name, rng):
    f = []
    if name == "qpsk_seq":
        f.append(Frame(rng, 0, 4, "qpsk", 0, 90, False))
    elif name == "qpsk_par":
        f.append(Frame(rng, 1, 8, "qpsk", 0, 45, True))
    elif name == "qpsk_lanes_abort":
        f.append(Frame(rng, 0, 1, "qpsk", 1, 20, True))
        f.append(Frame(rng, 1, 2, "qpsk", 1, 9, True, abort_at=3000))
        f.append(Frame(rng, 1, 3, "qpsk", 1, 40, False))
        f.append(Frame(rng, 0, 5, "qpsk", 1, 40, False, abort_at=777))
        f.append(Frame(rng, 0, 6, "qpsk", 1, 35, True))
        f.append(Frame(rng, 1, 7, "qpsk", 0, 60, True))
    elif name == "qam":
        f.append(Frame(rng, 0, 1, "qam16", 1, 25, True))
        f.append(Frame(rng, 1, 2, "qam64", 1, 30, False))
        f.append(Frame(rng, 0, 3, "qam256", 1, 36, True))
        f.append(Frame(rng, 1, 4, "qam1024", 1, 20, True))
        f.append(Frame(rng, 0, 5, "qam4096", 1, 40, True))
        f.append(Frame(rng, 1, 6, "qam4096", 0, 162, True))
    elif name == "apsk":
        f.append(Frame(rng, 0, 1, "8psk", 0, 108, True))
        f.append(Frame(rng, 1, 2, "16apsk", 1, 33, True))
        f.append(Frame(rng, 0, 3, "32apsk", 1, 40, True))
        f.append(Frame(rng, 1, 4, "32apsk", 0, 160, False))
    elif name == "column_row_parity":
        f.append(Frame(rng, 0, 1, "8psk", 0, 108, True, mode=1, columns=3, demux=[2, 0, 1]))
        f.append(Frame(rng, 1, 2, "16apsk", 1, 30, True, mode=1, columns=4, demux=[3, 1, 0, 2]))
        f.append(Frame(rng, 1, 3, "32apsk", 0, 135, True, mode=1, columns=5))
        f.append(Frame(rng, 0, 4, "8psk", 0, 108, True, mode=1, columns=3, abort_at=20000))
        f.append(Frame(rng, 0, 5, "32apsk", 0, 144, True, mode=1, columns=5, demux=[4, 3, 2, 1, 0]))
        f.append(Frame(rng, 1, 6, "8psk", 1, 27, True, mode=1, columns=3, demux=[1, 2, 0]))
    elif name == "column_row_parity_limits":
        f.append(Frame(rng, 0, 1, "16apsk", 1, 30, True, mode=1, columns=4,
                       twists=rng.integers(0, 4050, 4), demux=rng.permutation(4)))
        f.append(Frame(rng, 1, 2, "qpsk", 0, 45, True, mode=1, columns=2))
        f.append(Frame(rng, 0, 3, "8psk", 0, 107, True, mode=1, columns=3))
        f.append(Frame(rng, 1, 4, "qam4096", 1, 40, True, mode=1, columns=12))
        f.append(Frame(rng, 0, 5, "qam4096", 0, 162, True, mode=1, columns=12,
                       demux=rng.permutation(12)))
        f.append(Frame(rng, 1, 6, "16apsk", 1, 30, True, mode=1, columns=4, twists=[3, 0, 0, 0]))
    elif name == "column_row":
        f.append(Frame(rng, 0, 1, "8psk", 0, 108, False, mode=1, columns=3, demux=[2, 0, 1]))
        f.append(Frame(rng, 1, 2, "qam16", 0, 90, False, mode=1, columns=8,
                       twists=[0, 0, 2, 4, 4, 5, 7, 7], demux=rng.permutation(8)))
        f.append(Frame(rng, 1, 3, "qam256", 1, 36, False, mode=1, columns=8,
                       twists=rng.integers(0, 2025, 8), demux=rng.permutation(8)))
        f.append(Frame(rng, 0, 4, "qam64", 0, 120, False, mode=1, columns=12,
                       twists=rng.integers(0, 5400, 12), demux=rng.permutation(12)))
        f.append(Frame(rng, 0, 5, "qam4096", 0, 150, False, mode=1, columns=24,
                       twists=rng.integers(0, 2700, 24), demux=rng.permutation(24)))
    elif name == "colrow_back_to_back":
        # two 8PSK 3/5 frames with a held band, then a frame whose parity column
        # starts at its first row, all on one lane
        f.append(Frame(rng, 0, 1, "8psk", 0, 108, True, mode=1, columns=3, demux=[2, 0, 1]))
        f.append(Frame(rng, 0, 2, "8psk", 0, 108, True, mode=1, columns=3, demux=[1, 2, 0]))
        f.append(Frame(rng, 0, 3, "16apsk", 0, 135, True, mode=1, columns=4, demux=[3, 1, 0, 2]))
        f.append(Frame(rng, 1, 4, "qam64", 1, 30, False))
    elif name == "colrow_flush_start":
        # 8PSK with K = 110 groups ends its first parity stream inside a word
        # (second stream from parity group 30), so the close flushes a part
        # word in the cycle that the next frame's header starts the lane
        f.append(Frame(rng, 0, 1, "8psk", 0, 110, True, mode=1, columns=3, demux=[2, 0, 1]))
        f.append(Frame(rng, 0, 2, "16apsk", 0, 135, True, mode=1, columns=4, demux=[3, 1, 0, 2]))
        f.append(Frame(rng, 0, 3, "8psk", 0, 110, True, mode=1, columns=3, demux=[1, 2, 0]))
        f.append(Frame(rng, 0, 4, "8psk", 0, 110, True, mode=1, columns=3))
        f.append(Frame(rng, 1, 5, "qam64", 1, 30, False))
    elif name == "colrow_short_behind":
        # short frames whose parity column starts at row 0 complete words
        # fastest (Q = 15 and 9), here behind the longest drains: sequential
        # Q = 135 and a column-row frame with three bands left at its close
        f.append(Frame(rng, 0, 1, "qpsk", 0, 45, True))
        f.append(Frame(rng, 0, 2, "8psk", 1, 30, True, mode=1, columns=3))
        f.append(Frame(rng, 0, 3, "32apsk", 0, 135, True, mode=1, columns=5))
        f.append(Frame(rng, 0, 4, "8psk", 1, 30, True, mode=1, columns=3, demux=[1, 2, 0]))
        f.append(Frame(rng, 0, 5, "8psk", 0, 108, True, mode=1, columns=3))
        f.append(Frame(rng, 0, 6, "32apsk", 1, 36, True, mode=1, columns=5))
        f.append(Frame(rng, 0, 7, "qpsk", 0, 45, True))
        f.append(Frame(rng, 0, 8, "16apsk", 1, 30, True, mode=1, columns=4))
        f.append(Frame(rng, 1, 9, "qam16", 1, 30, False))
    elif name == "colrow_drain_abort":
        # the frame behind a draining frame is aborted after its tables, or
        # refused at its close, and the next one starts while the pool still
        # holds the chunk queue
        f.append(Frame(rng, 0, 1, "32apsk", 0, 135, True, mode=1, columns=5))
        f.append(Frame(rng, 0, 2, "8psk", 0, 108, True, mode=1, columns=3, abort_at=0))
        f.append(Frame(rng, 0, 3, "32apsk", 0, 144, True, mode=1, columns=5, demux=[4, 3, 2, 1, 0]))
        f.append(Frame(rng, 0, 4, "32apsk", 0, 135, True, mode=1, columns=5))
        f.append(Frame(rng, 0, 5, "8psk", 1, 30, True, mode=1, columns=3, twists=[0, 0, 7], cells=1))
        f.append(Frame(rng, 0, 6, "32apsk", 0, 144, True, mode=1, columns=5))
        f.append(Frame(rng, 0, 7, "8psk", 0, 108, True, mode=1, columns=3, abort_at=40))
        f.append(Frame(rng, 0, 8, "8psk", 1, 30, True, mode=1, columns=3))
        f.append(Frame(rng, 1, 9, "qam64", 1, 30, False))
    elif name == "column_row_pieces":
        # 16 columns of 4,050 rows: column 1 starts 18 lanes into a chunk, and
        # twist 5 on column 0 ends its run one row before column 1's start
        # piece completes
        twists = [5] + [0] * 15
        f.append(Frame(rng, 1, 1, "qam256", 0, 120, False, mode=1, columns=16, twists=twists))
        twists = [5, 0, 11, 0, 3, 17, 0, 0, 23, 1, 0, 0, 5, 0, 2, 0]
        f.append(Frame(rng, 1, 2, "qam256", 0, 90, False, mode=1, columns=16, twists=twists,
                       demux=rng.permutation(16)))
        f.append(Frame(rng, 0, 3, "qam16", 1, 30, False))
    elif name == "column_row_run_ends":
        # a twist of rows - 1 puts a column's run end and its final row in
        # consecutive rows
        # consecutive rows, all on one lane so that no other beat falls between
        f.append(Frame(rng, 1, 1, "16apsk", 1, 30, False, mode=1, columns=4, twists=[0, 0, 4049, 0]))
        f.append(Frame(rng, 1, 2, "qam16", 0, 90, False, mode=1, columns=4,
                       twists=[16199, 0, 0, 16199]))
        f.append(Frame(rng, 1, 3, "qam4096", 0, 150, False, mode=1, columns=12,
                       twists=[5399] * 12))
    elif name == "colrow_setup_close":
        # a frame whose only cell closes it while its last column words are
        # still in the column setup, after a frame whose geometry was good
        f.append(Frame(rng, 1, 1, "qam4096", 0, 165, True, mode=1, columns=24))
        f.append(Frame(rng, 1, 2, "qam4096", 0, 165, True, mode=1, columns=24,
                       twists=[0] * 23 + [1], cells=1))
    elif name == "colrow_slots":
        # columns without twist complete their chunks on the same rows, so
        # a slow pool fills every column's slot at once
        f.append(Frame(rng, 1, 1, "qam4096", 0, 150, False, mode=1, columns=24))
        f.append(Frame(rng, 0, 2, "qam16", 0, 90, False, mode=1, columns=8))
    elif name == "parity_guard":
        # strided parity at 12 llrs a cycle with Q = 13 beside a column-row
        # frame whose split chunks go ahead of parity in the queue
        f.append(Frame(rng, 0, 1, "qam4096", 0, 167, True))
        f.append(Frame(rng, 1, 2, "qam4096", 0, 150, False, mode=1, columns=24,
                       twists=rng.integers(0, 2700, 24)))
        f.append(Frame(rng, 0, 3, "qam4096", 0, 167, True))
    elif name == "parity_drain_lanes":
        # both lanes close a strided frame with Q = 135 at about the same
        # time, so both transposers drain a whole band; the memory lane then
        # sends a short strided frame alone at one cell a cycle, whose first
        # parity beat comes 335 cycles after the close
        f.append(Frame(rng, 0, 1, "qam4096", 0, 45, True))
        f.append(Frame(rng, 1, 2, "qam4096", 0, 45, True))
        f.append(Frame(rng, 0, 3, "qam4096", 1, 9, True))
    elif name == "drain_beside_strided":
        # the memory lane drains a band of Q = 135 while the satellite lane
        # reads a strided frame of Q = 13 at full rate, whose reader must
        # keep ahead of its own writer through the drain
        f.append(Frame(rng, 0, 1, "qam64", 0, 45, True))
        f.append(Frame(rng, 0, 3, "qam4096", 1, 9, True))
        f.append(Frame(rng, 1, 4, "qam64", 1, 36, False))
        f.append(Frame(rng, 1, 5, "qam64", 1, 36, False))
        f.append(Frame(rng, 1, 2, "qam4096", 0, 167, True))
    elif name == "abort_behind_drain":
        # a frame aborted after its tables closes while the frame before it on
        # the memory lane still drains a band of Q = 135, and only cells of
        # the satellite lane follow it
        f.append(Frame(rng, 0, 1, "qam4096", 0, 45, True))
        f.append(Frame(rng, 0, 2, "qam4096", 1, 9, True, abort_at=0))
        f.append(Frame(rng, 1, 4, "qam4096", 0, 90, False))
        f.append(Frame(rng, 1, 5, "qam4096", 0, 90, False))
    elif name == "abort_behind_drain_next":
        # two aborted frames behind a drain, the second while the first waits
        # in the spare closer, then a frame that starts before their markers
        # leave
        f.append(Frame(rng, 0, 1, "qam4096", 0, 45, True))
        f.append(Frame(rng, 0, 2, "qam4096", 1, 9, True, abort_at=0))
        f.append(Frame(rng, 0, 3, "qam4096", 1, 9, True, abort_at=0, abort_code=ERR_CELL_READ))
        f.append(Frame(rng, 0, 5, "qam4096", 1, 9, True))
        f.append(Frame(rng, 1, 4, "qam4096", 0, 90, False))
        f.append(Frame(rng, 1, 6, "16apsk", 1, 30, True, mode=1, columns=4, abort_at=500))
        f.append(Frame(rng, 1, 7, "qam64", 1, 30, False))
    elif name == "abort_behind_drain_lanes":
        # each lane closes a band of Q = 135 and ends two frames after their
        # tables while that close still drains (count and code errors on the
        # memory lane, drops on the satellite lane, see lane_order), then a
        # read error and a drop after a few cells, and good frames
        f.append(Frame(rng, 0, 1, "qam4096", 0, 45, True))
        f.append(Frame(rng, 1, 2, "qam4096", 0, 45, True))
        f.append(Frame(rng, 0, 3, "qam4096", 1, 9, True, abort_at=0, abort_code=ERR_CELL_COUNT))
        f.append(Frame(rng, 0, 4, "qam4096", 1, 9, True, abort_at=0, abort_code=ERR_CODE_INVALID))
        f.append(Frame(rng, 0, 5, "qam4096", 1, 9, True, abort_at=40, abort_code=ERR_CELL_READ))
        f.append(Frame(rng, 0, 6, "qam4096", 1, 9, True))
        f.append(Frame(rng, 1, 7, "qam4096", 1, 9, True, abort_at=0))
        f.append(Frame(rng, 1, 8, "qam4096", 1, 9, True, abort_at=5))
        f.append(Frame(rng, 1, 9, "qam4096", 1, 9, True, abort_at=0))
        f.append(Frame(rng, 1, 10, "16apsk", 1, 30, True, mode=1, columns=4))
        f.append(Frame(rng, 1, 11, "qam64", 1, 30, False))
    elif name == "reset_idle":
        f.append(Frame(rng, 1, 1, "16apsk", 1, 30, True, mode=1, columns=4, demux=[3, 1, 0, 2]))
    elif name == "reset_mid":
        f.append(Frame(rng, 1, 1, "qpsk", 1, 20, True, mode=1, columns=2))
        f.append(Frame(rng, 0, 2, "qam256", 1, 36, True))
        f.append(Frame(rng, 1, 3, "32apsk", 1, 40, True, mode=1, columns=5, demux=[4, 2, 0, 1, 3]))
    elif name == "error_codes":
        f.append(Frame(rng, 0, 1, "qpsk", 1, 20, True, abort_at=2500, abort_code=ERR_CELL_READ))
        f.append(Frame(rng, 1, 2, "qam64", 1, 30, False, abort_at=0, abort_code=ERR_CODE_INVALID))
        f.append(Frame(rng, 1, 3, "qpsk", 1, 40, False, abort_at=0, abort_code=ERR_CELL_COUNT))
        f.append(Frame(rng, 0, 4, "8psk", 0, 108, True, mode=1, columns=3, abort_at=9000,
                       abort_code=ERR_CELL_READ))
        f.append(Frame(rng, 1, 5, "qam16", 1, 30, False, mode=1, columns=8, abort_at=1200))
        f.append(Frame(rng, 0, 6, "qpsk", 1, 20, False, mode=3))
        f.append(Frame(rng, 1, 7, "16apsk", 1, 30, True, cells=4000))
        f.append(Frame(rng, 0, 8, "qpsk", 1, 25, False, cells=8110))
        f.append(Frame(rng, 1, 9, "qam16", 1, 36, True, mode=1, columns=4, cells=4049))
        f.append(Frame(rng, 0, 10, "qam256", 1, 36, True))
        f.append(Frame(rng, 1, 11, "32apsk", 1, 40, True, mode=1, columns=5, demux=[4, 2, 0, 1, 3]))
    elif name == "table_error":
        f.append(Frame(rng, 0, 1, "qpsk", 1, 20, False, mode=2))
        f.append(Frame(rng, 0, 7, "16apsk", 1, 30, False, cells=4000))
        f.append(Frame(rng, 1, 8, "qam64", 1, 30, True, mode=1, columns=6, cells=2000))
        f.append(Frame(rng, 1, 2, "qpsk", 1, 40, True, abort_at=100))
        f.append(Frame(rng, 0, 3, "32apsk", 1, 41, True))
        f.append(Frame(rng, 1, 4, "qpsk", 1, 25, True))
    elif name == "table_refused":
        # parity reordering with fewer parity groups than bits a cell, and a
        # twisted parity column, each followed by a served frame on its lane
        f.append(Frame(rng, 0, 5, "qam4096", 1, 41, True))
        f.append(Frame(rng, 0, 9, "qpsk", 1, 20, True))
        f.append(Frame(rng, 1, 6, "qam16", 0, 135, True, mode=1, columns=4, twists=[0, 0, 0, 2]))
        f.append(Frame(rng, 1, 10, "qam16", 0, 135, True, mode=1, columns=4))
    elif name == "rot_short":
        f.append(RotatedFrame(rng, 0, 1, "rqpsk", 1, 20, True, limit_basis(rng, 2)))
        f.append(RotatedFrame(rng, 0, 2, "rqam16", 1, 30, False, limit_basis(rng, 4), mode=1,
                              columns=8, twists=rng.integers(0, 2025, 8),
                              demux=rng.permutation(8)))
        f.append(RotatedFrame(rng, 0, 3, "rqam64", 1, 36, True, limit_basis(rng, 6)))
        f.append(RotatedFrame(rng, 0, 4, "rqam256", 1, 40, False, limit_basis(rng, 8), mode=1,
                              columns=8, twists=rng.integers(0, 2025, 8)))
    elif name == "rot_normal":
        f.append(RotatedFrame(rng, 0, 1, "rqpsk", 0, 90, True, rotation_basis(2)))
        f.append(RotatedFrame(rng, 0, 2, "rqam16", 0, 120, False, rotation_basis(4), mode=1,
                              columns=8, twists=rng.integers(0, 8100, 8),
                              demux=rng.permutation(8), noise_scale=65535))
        f.append(RotatedFrame(rng, 0, 3, "rqam64", 0, 135, True, rotation_basis(6, 0.7)))
        f.append(RotatedFrame(rng, 0, 4, "rqam256", 0, 150, False, rotation_basis(8), mode=1,
                              columns=16, twists=rng.integers(0, 4050, 16),
                              demux=rng.permutation(16)))
    elif name == "rot_lanes":
        # rotated frames between class 0 and 1 frames, a singular basis among
        # them, with both lanes busy
        f.append(RotatedFrame(rng, 0, 1, "rqam64", 1, 30, False, random_basis(rng, 6), mode=1,
                              columns=12, twists=rng.integers(0, 1350, 12),
                              demux=rng.permutation(12)))
        f.append(Frame(rng, 0, 2, "qam256", 1, 36, True, stray_basis=True))
        f.append(RotatedFrame(rng, 0, 3, "rqam16", 1, 25, True, (300, 300, 300, 300)))
        f.append(Frame(rng, 0, 4, "32apsk", 1, 40, True, stray_basis=True))
        f.append(RotatedFrame(rng, 0, 5, "rqam256", 1, 36, True, random_basis(rng, 8)))
        f.append(Frame(rng, 1, 6, "qam64", 1, 30, False, stray_basis=True))
        f.append(Frame(rng, 1, 7, "16apsk", 1, 33, True, stray_basis=True))
        f.append(Frame(rng, 1, 8, "qam256", 1, 36, True))
        f.append(Frame(rng, 1, 9, "8psk", 1, 27, True, stray_basis=True))
    elif name == "rot_shift_ends":
        # every size at shift 0 with low scales and weights, so that llrs
        # fall on both sides of the clamp, and at shift 63 with the largest
        # products, all of which round to zero
        f.append(RotatedFrame(rng, 0, 1, "rqpsk", 1, 20, False, small_basis(rng, 2),
                              noise_scale=1, shift=0, weight_top=4))
        f.append(RotatedFrame(rng, 0, 2, "rqam16", 1, 30, False, small_basis(rng, 4), mode=1,
                              columns=8, demux=rng.permutation(8), noise_scale=3, shift=0,
                              weight_top=3))
        f.append(RotatedFrame(rng, 0, 3, "rqam64", 1, 36, True, small_basis(rng, 6),
                              noise_scale=2, shift=0, weight_top=2))
        f.append(RotatedFrame(rng, 0, 4, "rqam256", 1, 40, False, small_basis(rng, 8), mode=1,
                              columns=8, twists=rng.integers(0, 2025, 8), noise_scale=1,
                              shift=0, weight_top=1))
        f.append(RotatedFrame(rng, 0, 5, "rqpsk", 1, 25, False, singular_basis(2, 1, 0),
                              noise_scale=0xFFFF, shift=63))
        f.append(RotatedFrame(rng, 0, 6, "rqam16", 1, 30, False, singular_basis(4, -1, 1),
                              noise_scale=0xFFFF, shift=63))
        f.append(RotatedFrame(rng, 0, 7, "rqam64", 1, 36, False, limit_basis(rng, 6), mode=1,
                              columns=12, twists=rng.integers(0, 1350, 12),
                              noise_scale=0xFFFF, shift=63))
        f.append(RotatedFrame(rng, 0, 8, "rqam256", 1, 36, True, singular_basis(8, 1, 0),
                              noise_scale=0xFFFF, shift=63))
    elif name == "rot_scale_max":
        # every size twice at the largest noise scale, once at the usual
        # shift and once at shift 0 with a singular basis, whose corner cells
        # give the largest raw metrics of either sign
        f.append(RotatedFrame(rng, 0, 1, "rqpsk", 1, 20, False, rotation_basis(2),
                              noise_scale=0xFFFF))
        f.append(RotatedFrame(rng, 0, 2, "rqam16", 1, 30, False, limit_basis(rng, 4), mode=1,
                              columns=4, twists=rng.integers(0, 4050, 4),
                              demux=rng.permutation(4), noise_scale=0xFFFF))
        f.append(RotatedFrame(rng, 0, 3, "rqam64", 1, 36, True, rotation_basis(6),
                              noise_scale=0xFFFF))
        f.append(RotatedFrame(rng, 0, 4, "rqam256", 1, 40, False, limit_basis(rng, 8),
                              noise_scale=0xFFFF))
        f.append(RotatedFrame(rng, 0, 5, "rqpsk", 1, 25, False, singular_basis(2, -1, 1),
                              noise_scale=0xFFFF, shift=0))
        f.append(RotatedFrame(rng, 0, 6, "rqam16", 1, 30, False, singular_basis(4, 1, 0),
                              noise_scale=0xFFFF, shift=0))
        f.append(RotatedFrame(rng, 0, 7, "rqam64", 1, 36, False, singular_basis(6, -1, 0),
                              mode=1, columns=6, demux=rng.permutation(6),
                              noise_scale=0xFFFF, shift=0))
        f.append(RotatedFrame(rng, 0, 8, "rqam256", 1, 40, False, singular_basis(8, 1, 1),
                              noise_scale=0xFFFF, shift=0))
    elif name == "rot_table_error":
        # a rotated table set on the satellite lane, BITS 3 and 10, and a
        # basis one step outside the range on either component, each ending
        # with TABLE; a basis at the limit is served
        f.append(RotatedFrame(rng, 1, 1, "rqam16", 1, 30, False, limit_basis(rng, 4)))
        f.append(Frame(rng, 1, 2, "qam16", 1, 30, False))
        f.append(RotatedFrame(rng, 0, 3, "rqam64", 1, 30, False, outside_basis(rng, 6, 0)))
        f.append(RotatedFrame(rng, 0, 4, "rqam16", 1, 30, False, random_basis(rng, 4), bits=3))
        f.append(RotatedFrame(rng, 0, 5, "rqam256", 1, 36, False, limit_basis(rng, 8)))
        f.append(RotatedFrame(rng, 0, 6, "rqam256", 1, 36, False, outside_basis(rng, 8, 1)))
        f.append(RotatedFrame(rng, 0, 7, "rqam16", 1, 30, False, random_basis(rng, 4), bits=10))
        f.append(RotatedFrame(rng, 0, 8, "rqpsk", 1, 20, False, (-2048, 0, 1000, 1047)))
        f.append(RotatedFrame(rng, 0, 9, "rqam64", 1, 30, False, limit_basis(rng, 6)))
    elif name == "rot_reset_mid":
        f.append(RotatedFrame(rng, 0, 1, "rqam64", 1, 30, True, random_basis(rng, 6)))
        f.append(Frame(rng, 1, 2, "qam16", 1, 30, True))
        f.append(RotatedFrame(rng, 0, 3, "rqam256", 1, 36, True, limit_basis(rng, 8)))
    elif name == "colrow_rows_wrap":
        # normal column-row frames whose ROWS * COLUMNS is N plus a multiple
        # of 2^18 (16 columns of 20434, 36818 and 53202 rows, 8 of 40868 and
        # 24 of 35468), each followed by a served frame on its lane
        f.append(Frame(rng, 0, 1, "qam256", 0, 90, False, mode=1, columns=16, rows=20434))
        f.append(Frame(rng, 0, 2, "qam256", 1, 36, False, mode=1, columns=8))
        f.append(Frame(rng, 0, 3, "qam4096", 0, 120, False, mode=1, columns=24, rows=35468))
        f.append(Frame(rng, 0, 4, "qam4096", 1, 36, False, mode=1, columns=24,
                       twists=rng.integers(0, 675, 24), demux=rng.permutation(24)))
        f.append(Frame(rng, 0, 5, "qam256", 0, 150, False, mode=1, columns=16, rows=53202,
                       twists=rng.integers(0, 4050, 16), demux=rng.permutation(16)))
        f.append(Frame(rng, 0, 6, "qam256", 0, 150, False, mode=1, columns=16,
                       twists=rng.integers(0, 4050, 16), demux=rng.permutation(16)))
        f.append(Frame(rng, 1, 7, "qam256", 0, 120, False, mode=1, columns=16, rows=36818))
        f.append(Frame(rng, 1, 8, "qam16", 1, 30, False, mode=1, columns=8))
        f.append(Frame(rng, 1, 9, "qam256", 0, 90, False, mode=1, columns=8, rows=40868,
                       twists=rng.integers(0, 8100, 8)))
        f.append(Frame(rng, 1, 10, "qam256", 1, 36, False, mode=1, columns=8,
                       twists=rng.integers(0, 2025, 8), demux=rng.permutation(8)))
    elif name == "colrow_rows_wrap_short":
        # the same for short frames (8 columns of 34793 rows, at one and two
        # cells a row, and 24 of 33443); the set with parity reordering is
        # served with the right ROWS, and its parity columns refuse it too
        f.append(Frame(rng, 0, 1, "qam256", 1, 36, False, mode=1, columns=8, rows=34793))
        f.append(Frame(rng, 0, 2, "qam256", 1, 36, False, mode=1, columns=8))
        f.append(Frame(rng, 0, 3, "qam4096", 1, 30, False, mode=1, columns=24, rows=33443))
        f.append(Frame(rng, 0, 4, "qam4096", 1, 30, False, mode=1, columns=24))
        f.append(Frame(rng, 0, 5, "qam16", 1, 36, True, mode=1, columns=8, rows=34793))
        f.append(Frame(rng, 0, 6, "qam16", 1, 36, True, mode=1, columns=8))
        f.append(Frame(rng, 1, 7, "qam16", 1, 30, False, mode=1, columns=8, rows=34793))
        f.append(Frame(rng, 1, 8, "qam16", 1, 30, False, mode=1, columns=8))
        f.append(Frame(rng, 1, 9, "qam4096", 1, 40, False, mode=1, columns=24, rows=33443,
                       twists=rng.integers(0, 675, 24), demux=rng.permutation(24)))
        f.append(Frame(rng, 1, 10, "qam4096", 1, 40, False, mode=1, columns=24,
                       twists=rng.integers(0, 675, 24), demux=rng.permutation(24)))
    elif name == "colrow_rows_wrap16":
        # ROWS * COLUMNS equal to N plus a multiple of 2^16 that is not one of
        # 2^18, on 2, 4, 6, 10, 12 and 20 columns
        f.append(Frame(rng, 0, 1, "qam4096", 0, 150, False, mode=1, columns=12, rows=21784))
        f.append(Frame(rng, 0, 2, "qam4096", 1, 30, False, mode=1, columns=12))
        f.append(Frame(rng, 0, 3, "qpsk", 1, 20, False, mode=1, columns=2, rows=40868))
        f.append(Frame(rng, 0, 4, "qam1024", 1, 30, False, mode=1, columns=20, rows=17194))
        f.append(Frame(rng, 0, 5, "qam1024", 1, 30, False, mode=1, columns=20, rows=49962))
        f.append(Frame(rng, 0, 6, "qam1024", 1, 30, False, mode=1, columns=20))
        f.append(Frame(rng, 0, 7, "qam4096", 1, 30, False, mode=1, columns=12, rows=17734))
        f.append(Frame(rng, 0, 8, "qam1024", 1, 30, False, mode=1, columns=10, rows=34388))
        f.append(Frame(rng, 0, 9, "qam1024", 1, 30, False, mode=1, columns=10))
        f.append(Frame(rng, 1, 10, "qam16", 1, 30, False, mode=1, columns=4, rows=20434))
        f.append(Frame(rng, 1, 11, "qam16", 1, 30, False, mode=1, columns=4, rows=53202))
        f.append(Frame(rng, 1, 12, "16apsk", 1, 30, False, mode=1, columns=4))
        f.append(Frame(rng, 1, 13, "qam64", 1, 30, False, mode=1, columns=6, rows=35468))
        f.append(Frame(rng, 1, 14, "32apsk", 1, 30, False, mode=1, columns=10, rows=34388))
        f.append(Frame(rng, 1, 15, "qam64", 1, 30, False, mode=1, columns=6))
    elif name == "colrow_wide_lanes":
        # served column-row frames side by side, 24 columns at two cells a row
        # on the memory lane and 12 at one cell a row on the satellite lane,
        # so that both lanes' last rows complete chunks in the same cycles
        f.append(Frame(rng, 0, 1, "qam4096", 1, 30, False, mode=1, columns=24))
        f.append(Frame(rng, 1, 2, "qam4096", 1, 30, False, mode=1, columns=12))
        f.append(Frame(rng, 0, 3, "qam4096", 1, 30, False, mode=1, columns=24))
        f.append(Frame(rng, 1, 4, "qam4096", 1, 30, False, mode=1, columns=12))
    elif name == "table_columns_edges":
        # COLUMNS 0, 1, half, three times BITS and 25 to 31, the last with
        # ROWS * COLUMNS equal to N where it can be, ROWS next to N / COLUMNS,
        # 0, 65535 and N / COLUMNS plus 2^12 and 2^13, 16 columns on a short
        # frame, and a served set with its spare column words full
        f.append(Frame(rng, 0, 1, "qam256", 1, 36, False, mode=1, columns=24))
        f.append(Frame(rng, 0, 2, "qam256", 1, 36, False, mode=1, columns=16, rows=1012))
        f.append(Frame(rng, 0, 3, "qam256", 1, 36, False, mode=1, columns=16, rows=1013))
        f.append(Frame(rng, 0, 4, "qam256", 1, 36, False, mode=1, columns=16,
                       rows=1012 + (1 << 14)))
        f.append(Frame(rng, 0, 5, "qam256", 1, 36, False, mode=1, columns=8))
        f.append(Frame(rng, 0, 6, "qam4096", 1, 30, False, mode=1, columns=25))
        f.append(Frame(rng, 0, 7, "qam4096", 1, 30, False, mode=1, columns=30))
        f.append(Frame(rng, 0, 8, "qam4096", 1, 30, False, mode=1, columns=28, rows=579))
        f.append(Frame(rng, 0, 9, "qam4096", 1, 30, False, mode=1, columns=31, rows=0xFFFF))
        f.append(Frame(rng, 0, 10, "qam4096", 1, 30, False, mode=1, columns=12))
        f.append(Frame(rng, 1, 11, "qam4096", 1, 30, False, mode=1, columns=0))
        f.append(Frame(rng, 1, 12, "qam4096", 1, 30, False, mode=1, columns=0, rows=N_SHORT // 12))
        f.append(Frame(rng, 1, 13, "qam4096", 1, 30, False, mode=1, columns=6))
        f.append(Frame(rng, 1, 14, "qam64", 1, 30, False, mode=1, columns=1))
        f.append(Frame(rng, 1, 15, "qam4096", 1, 30, False, mode=1, columns=12))
        f.append(Frame(rng, 1, 16, "qam4096", 1, 30, False, mode=1, columns=12, rows=1349))
        f.append(Frame(rng, 1, 17, "qam4096", 1, 30, False, mode=1, columns=12, rows=1351))
        f.append(Frame(rng, 1, 18, "qam4096", 1, 30, False, mode=1, columns=12,
                       rows=1350 + (1 << 12)))
        f.append(Frame(rng, 1, 19, "qam4096", 1, 30, False, mode=1, columns=12,
                       rows=1350 + (1 << 13)))
        f.append(Frame(rng, 1, 20, "qam4096", 1, 30, False, mode=1, columns=12, rows=0))
        f.append(Frame(rng, 1, 21, "qam4096", 1, 30, False, mode=1, columns=12, rows=0xFFFF))
        f.append(Frame(rng, 1, 22, "qam4096", 1, 30, False, mode=1, columns=12,
                       spare={c: 0xFFFF | (31 << 16) for c in range(12, 24)}))
    elif name == "table_twist_edges":
        # one TWIST of a 24-column set (675 rows) at ROWS and ROWS + 1, at
        # powers of two from 2^10 alone or plus a value below ROWS, at
        # ROWS + 2^15 and at 65535; then 4,050 rows with 2^12 and 2^15 + 1,
        # twists of ROWS - 1 on every column, and spare column words at 65535
        for subslot, twist in enumerate([675, 676, 1 << 10, (1 << 10) + 674, (1 << 11) + 1,
                                         (1 << 12) + 100, 1 << 13, (1 << 14) + 674, 1 << 15,
                                         (1 << 15) + 675, 0xFFFF], start=1):
            f.append(Frame(rng, subslot % 2, subslot, "qam4096", 1, 30, False, mode=1,
                           columns=24, twists=one_twist(rng, 24, twist),
                           demux=rng.permutation(24)))
        f.append(Frame(rng, 1, 12, "qam16", 1, 30, False, mode=1, columns=4,
                       twists=one_twist(rng, 4, 1 << 12)))
        f.append(Frame(rng, 0, 13, "qam16", 1, 30, False, mode=1, columns=4,
                       twists=one_twist(rng, 4, (1 << 15) + 1)))
        f.append(Frame(rng, 0, 14, "qam4096", 1, 30, False, mode=1, columns=24, twists=[674] * 24))
        f.append(Frame(rng, 1, 15, "qam4096", 1, 30, False, mode=1, columns=12,
                       twists=rng.integers(0, 1350, 12),
                       spare={c: 0xFFFF | (int(rng.integers(0, 32)) << 16) for c in range(12, 24)}))
        f.append(Frame(rng, 0, 16, "qam4096", 1, 30, False, mode=1, columns=24,
                       twists=rng.integers(0, 675, 24)))
    elif name == "table_demux_edges":
        # a DEMUX entry at COLUMNS, at 24 to 31, at a used entry plus a power
        # of two, and a repeated entry, with served sets between, one of them
        # with repeated and out-of-range entries in its spare column words
        f.append(Frame(rng, 0, 1, "qam4096", 1, 30, False, mode=1, columns=24,
                       demux=swap_demux(rng, 24, 5, 24)))
        f.append(Frame(rng, 1, 2, "qam4096", 1, 30, False, mode=1, columns=24,
                       demux=swap_demux(rng, 24, 7, 31)))
        f.append(Frame(rng, 0, 3, "qam4096", 1, 30, False, mode=1, columns=24,
                       demux=swap_demux(rng, 24, 12, 28)))
        f.append(Frame(rng, 1, 4, "qam4096", 1, 30, False, mode=1, columns=24,
                       demux=swap_demux(rng, 24, 0, 17)))
        f.append(Frame(rng, 0, 5, "qam256", 1, 36, False, mode=1, columns=8,
                       demux=swap_demux(rng, 8, 5, 13)))
        f.append(Frame(rng, 1, 6, "qam256", 1, 36, False, mode=1, columns=8,
                       demux=swap_demux(rng, 8, 0, 8)))
        f.append(Frame(rng, 0, 7, "qam4096", 1, 30, False, mode=1, columns=12,
                       demux=swap_demux(rng, 12, 3, 19)))
        f.append(Frame(rng, 1, 8, "qam4096", 1, 30, False, mode=1, columns=12,
                       demux=swap_demux(rng, 12, 3, 15)))
        f.append(Frame(rng, 0, 9, "qam16", 1, 30, False, mode=1, columns=4,
                       demux=swap_demux(rng, 4, 2, 6)))
        f.append(Frame(rng, 1, 10, "qam256", 1, 36, False, mode=1, columns=8,
                       demux=swap_demux(rng, 8, 1, 31)))
        f.append(Frame(rng, 0, 11, "qam4096", 1, 30, False, mode=1, columns=24,
                       demux=rng.permutation(24)))
        f.append(Frame(rng, 1, 12, "qam256", 1, 36, False, mode=1, columns=8,
                       demux=rng.permutation(8),
                       spare={c: (int(rng.integers(0, 32)) << 16) for c in range(8, 24)}))
        f.append(Frame(rng, 0, 13, "qam256", 1, 36, False, mode=1, columns=8,
                       demux=rng.permutation(8)))
    elif name == "table_groups_edges":
        # K_GROUPS at and past the group count, up to 255, Q of 136, 180 and
        # 128 where the rules allow 135 and 72, too many parity columns, and
        # K_GROUPS 0 on a short frame with parity reordering, which is served
        f.append(Frame(rng, 0, 1, "qam4096", 1, 45, False))
        f.append(Frame(rng, 1, 2, "qam4096", 1, 255, True))
        f.append(Frame(rng, 0, 3, "qam4096", 1, 45, False, mode=1, columns=12))
        f.append(Frame(rng, 1, 4, "qam4096", 1, 46, True))
        f.append(Frame(rng, 0, 5, "qam4096", 1, 0, True))
        f.append(Frame(rng, 1, 6, "qam4096", 1, 44, False))
        f.append(Frame(rng, 0, 7, "qam4096", 0, 180, False))
        f.append(Frame(rng, 1, 8, "qam4096", 0, 44, True))
        f.append(Frame(rng, 0, 9, "qam4096", 0, 0, True))
        f.append(Frame(rng, 1, 10, "qam4096", 1, 255, True, mode=1, columns=12))
        f.append(Frame(rng, 1, 11, "qam16", 1, 0, True, mode=1, columns=4))
        f.append(Frame(rng, 0, 12, "qpsk", 0, 52, True, mode=1, columns=2))
        f.append(Frame(rng, 0, 13, "qam4096", 1, 40, True, mode=1, columns=12))
        f.append(Frame(rng, 1, 14, "qam4096", 0, 45, True))
    elif name == "table_class_edges":
        # CLASS 3, CLASS 0 with BITS 6, 10 and 12, CLASS 1 with odd BITS and
        # CLASS 2 with BITS 12, all of which divide N, each followed by a
        # served frame on its lane
        f.append(Frame(rng, 0, 1, "qam4096", 1, 30, False, table_class=3))
        f.append(Frame(rng, 0, 2, "qam4096", 1, 30, False))
        f.append(Frame(rng, 1, 3, "8psk", 1, 30, False, table_bits=6))
        f.append(Frame(rng, 1, 4, "8psk", 1, 30, False))
        f.append(Frame(rng, 0, 5, "32apsk", 1, 30, False, table_bits=10))
        f.append(Frame(rng, 0, 6, "32apsk", 1, 30, False))
        f.append(Frame(rng, 1, 7, "16apsk", 1, 30, False, table_bits=12))
        f.append(Frame(rng, 1, 8, "qam4096", 1, 30, False))
        f.append(Frame(rng, 0, 9, "qam256", 1, 30, False, table_bits=9))
        f.append(Frame(rng, 1, 10, "qam16", 1, 30, False, table_bits=5))
        f.append(Frame(rng, 1, 11, "qam16", 1, 30, False))
        f.append(Frame(rng, 0, 12, "qam16", 1, 30, False, table_bits=3))
        f.append(RotatedFrame(rng, 0, 13, "rqam16", 1, 30, False, random_basis(rng, 4), bits=12))
        f.append(RotatedFrame(rng, 0, 14, "rqam64", 1, 30, False, limit_basis(rng, 6)))
    elif name == "rot_basis_wrap":
        # bases whose (2**h - 1) * (|U1| + |U2|) or the Q sum passes 2047 by
        # a little more than 2^12 to 2^15, or is 4096 itself, each followed by
        # a basis at the limit
        f.append(RotatedFrame(rng, 0, 1, "rqam256", 1, 36, False, (137, -137, 50, -50)))
        f.append(RotatedFrame(rng, 0, 2, "rqam256", 1, 36, False, limit_basis(rng, 8)))
        f.append(RotatedFrame(rng, 0, 3, "rqam256", 1, 36, False, (547, 0, 0, 100)))
        f.append(RotatedFrame(rng, 0, 4, "rqam256", 1, 36, False, (-1093, 0, 0, 100)))
        f.append(RotatedFrame(rng, 0, 5, "rqam256", 1, 36, False, (-2048, 137, 0, 100)))
        f.append(RotatedFrame(rng, 0, 6, "rqam256", 1, 36, False, (100, 0, 137, -137)))
        f.append(RotatedFrame(rng, 0, 7, "rqam256", 1, 36, False, (100, 0, -2048, -2048)))
        f.append(RotatedFrame(rng, 0, 8, "rqam256", 1, 36, False, limit_basis(rng, 8)))
        f.append(RotatedFrame(rng, 0, 9, "rqam64", 1, 30, False, (586, 0, 0, 100)))
        f.append(RotatedFrame(rng, 0, 10, "rqam64", 1, 30, False, limit_basis(rng, 6)))
        f.append(RotatedFrame(rng, 0, 11, "rqam16", 1, 30, False, (0, -1366, 100, 0)))
        f.append(RotatedFrame(rng, 0, 12, "rqam16", 1, 30, False, limit_basis(rng, 4)))
        f.append(RotatedFrame(rng, 0, 13, "rqpsk", 1, 20, False, (-2048, -2048, 0, 100)))
        f.append(RotatedFrame(rng, 0, 14, "rqpsk", 1, 20, False, limit_basis(rng, 2)))
    else:
        raise ValueError(name)
    return f


def write_hex(path, values, digits, comment):
    with open(path, "w") as out:
        out.write(f"// {comment}\n")
        for v in values:
            out.write(f"{v:0{digits}x}\n")


def gaps(name, frames):
    """Idle cycles kept before chosen beats: (beat index, cycles)."""
    if name != "colrow_setup_close":
        return []
    # the second frame's last column word waits after a gap, long enough for
    # the first frame's end marker to leave, and its only cell follows it at
    # once, so only the column setup holds the close
    first = len(frames[0].beats()[0])
    return [(first + 1 + 63, 10)]


def cut_frames(name, rng):
    """Frames that a mid-traffic reset cuts, one a lane, before the frames of the scenario."""
    if name == "reset_mid":
        return [Frame(rng, 0, 20, "qam64", 0, 120, True),
                Frame(rng, 1, 21, "8psk", 0, 108, True, mode=1, columns=3, demux=[1, 2, 0])]
    if name == "rot_reset_mid":
        return [RotatedFrame(rng, 0, 20, "rqam16", 1, 30, True, limit_basis(rng, 4)),
                Frame(rng, 1, 21, "qam64", 1, 30, True)]
    return []


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("scenario")
    parser.add_argument("outdir")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    cut = cut_frames(args.scenario, rng)
    frames = scenario(args.scenario, rng)
    if args.scenario in ("rot_shift_ends", "rot_scale_max"):
        check_reach(args.scenario, frames)
    chunks, ends = [], []
    table_errors = 0

    # the reset falls halfway through the cut frames' beats; they have no end
    # and only the llr beats of what was sent before it are expected
    cut_beats, expect_llr, reset_words = [], [], []
    if cut:
        cut_lane = [[], []]
        cut_expect = [[], []]
        for fr in cut:
            beats, expect = fr.beats()
            cut_lane[fr.lane] += beats
            cut_expect[fr.lane] += expect
            c = fr.chunks()
            chunks += c
            ends.append((fr.subslot << 24) | len(c))
        cut_beats = interleave(rng, cut_lane, 0.5)
        cut_beats = cut_beats[: len(cut_beats) // 2]
        sent = [sum(1 for b in cut_beats if (b >> 43) & 1 == lane) for lane in (0, 1)]
        for lane in (0, 1):
            expect_llr += cut_expect[lane][: sent[lane]]
        reset_words = [len(cut_beats)] + sent
        if args.scenario == "rot_reset_mid":
            assert 65 < sent[0] < len(cut_lane[0]), "the reset must fall among the rotated cells"

    frame_beats = []
    for fr in frames:
        beats, expect = fr.beats()
        frame_beats.append(beats)
        expect_llr += expect
        c = fr.chunks()
        end, code, table_error = fr.end()
        chunks += c
        ends.append((fr.subslot << 24) | (code << 20) | (end << 16) | len(c))
        table_errors += int(table_error)
    merged = cut_beats + lane_order(args.scenario, rng, frames, frame_beats)
    os.makedirs(args.outdir, exist_ok=True)
    note = f"generated by inpath_ref.py, scenario {args.scenario}, seed {args.seed}"
    write_hex(os.path.join(args.outdir, "beats.hex"), merged, 11, note)
    write_hex(os.path.join(args.outdir, "llrs.hex"), expect_llr, 20,
              note + ", bit 76 leaves the llrs of the beat unchecked")
    write_hex(os.path.join(args.outdir, "chunks.hex"), chunks, 41, note)
    write_hex(os.path.join(args.outdir, "ends.hex"), ends + [table_errors], 8, note)
    gap_path = os.path.join(args.outdir, "gaps.hex")
    gap_list = gaps(args.scenario, frames)
    if gap_list:
        with open(gap_path, "w") as out:
            out.write(f"// {note}, beat index and idle cycles before it\n")
            for index, idle in gap_list:
                out.write(f"{index:08x} {idle:08x}\n")
    elif os.path.exists(gap_path):
        os.remove(gap_path)
    reset_path = os.path.join(args.outdir, "reset.hex")
    if reset_words:
        write_hex(reset_path, reset_words, 8, note + ", reset beat and llr beats sent a lane")
    elif os.path.exists(reset_path):
        os.remove(reset_path)


if __name__ == "__main__":
    main()
