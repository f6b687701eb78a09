"""Gaussian noise on the constellation and cell-word packing."""

import numpy as np

from .demap import CLASS_ROTATED, IQ_MAX, energy, modulate


def sigma_for(ts, esn0_db):
    """Per-axis noise for an Es/N0 in dB on this table set's points."""
    return float(np.sqrt(energy(ts) / (2.0 * 10 ** (esn0_db / 10.0))))


def esn0_from_ebn0(ebn0_db, bits, rate):
    return ebn0_db + 10.0 * np.log10(bits * rate)


def delay_q(i, q):
    """Transmit-side Q delay of rotated frames: cell i carries the I
    component of point i and the Q component of point i - 1 (mod n)."""
    return np.asarray(i), np.roll(np.asarray(q), 1)


def transmit(ts, cell_bits, sigma, rng, csi=255):
    """Noisy cells: (I, Q, csi) arrays, I and Q rounded and clipped to 12 bits.
    Rotated frames leave with their Q components delayed by one cell."""
    i, q = modulate(ts, cell_bits)
    if ts.cls == CLASS_ROTATED:
        i, q = delay_q(i, q)
    noisy_i = np.clip(np.round(i + sigma * rng.standard_normal(len(i))), -IQ_MAX, IQ_MAX).astype(np.int64)
    noisy_q = np.clip(np.round(q + sigma * rng.standard_normal(len(q))), -IQ_MAX, IQ_MAX).astype(np.int64)
    weights = np.broadcast_to(np.asarray(csi, dtype=np.int64), noisy_i.shape).copy()
    return noisy_i, noisy_q, weights


def cell_words(i, q, csi):
    """Cells in the satellite tdata layout: I [11:0], Q [23:12], weight [31:24]."""
    return ((np.asarray(i) & 0xFFF) | ((np.asarray(q) & 0xFFF) << 12) | ((np.asarray(csi) & 0xFF) << 24)).astype(np.int64)


def unpack_cells(words):
    words = np.asarray(words, dtype=np.int64)
    i = words & 0xFFF
    q = (words >> 12) & 0xFFF
    i = np.where(i >= 0x800, i - 0x1000, i)
    q = np.where(q >= 0x800, q - 0x1000, q)
    return i, q, (words >> 24) & 0xFF
