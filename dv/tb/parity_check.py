#!/usr/bin/env python3
"""Parity check of hard-decision words read back from the pool.

Usage: parity_check.py REGS HARD RECORDS

REGS is the register script that loaded the engine, HARD the readback dump
of the testbench and RECORDS its dump of the output records. The parity
check matrix of each code slot is built with galois from the descriptors
that the script wrote, so nothing here comes from the reference model.
Every frame whose record reports convergence must satisfy all its checks.
Prints one line a frame and a closing line "parity: N checked, N failed",
and exits 1 on a failure or when no frame was checked.
"""

import sys

import galois
import numpy as np

CIRC = 360
GF2 = galois.GF2
HEADER = 0x800
DESCRIPTORS = 0x10000
CODE_COMMIT = 0x020


def read_script(path):
    """Header words and descriptor entries as the engine holds them."""
    headers = {}
    store = {}
    active = {}
    with open(path) as handle:
        for line in handle:
            if not line.strip() or line.startswith("#"):
                continue
            address, data = (int(field, 16) for field in line.split())
            if HEADER <= address < HEADER + 32 * 64:
                offset = address - HEADER
                slot, bank, word = offset // 64, (offset % 64) // 32, (offset % 32) // 4
                headers.setdefault((slot, bank), [0] * 8)[word] = data
            elif DESCRIPTORS <= address < DESCRIPTORS + 4 * 16384:
                store[(address - DESCRIPTORS) // 4] = data
            elif address == CODE_COMMIT:
                active[data & 0x1F] = 1 - active.get(data & 0x1F, 0)
    codes = {}
    for slot, bank in active.items():
        words = headers.get((slot, bank))
        if not words or not words[0] & 1:
            continue
        base, count = words[1] & 0x3FFF, (words[1] >> 16) & 0x7FFF
        entries = [store[base + e] for e in range(count)]
        codes[slot] = {
            "short": bool(words[0] >> 1 & 1),
            "k_bch": words[3] >> 16,
            "descriptors": [(e & 0xFF, (e >> 8) & 0x1FF, bool(e >> 17 & 1), bool(e >> 18 & 1)) for e in entries],
        }
    return codes


def read_blocks(path):
    """Blocks of hex words, each after a '# key ...' line."""
    blocks = []
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if not line:
                continue
            if line.startswith("#"):
                fields = line[1:].split()
                if fields and fields[0] in ("stream", "frame"):
                    blocks.append((fields, []))
                continue
            blocks[-1][1].append(int(line, 16))
    return blocks


CIRCULANTS = {}


def circulant(shift, staircase):
    """Check row r sees lane (r + shift) mod 360; a staircase has no row 0."""
    key = (shift, staircase)
    if key not in CIRCULANTS:
        rows = np.arange(CIRC)
        matrix = GF2.Zeros((CIRC, CIRC))
        matrix[rows, (rows + shift) % CIRC] = 1
        if staircase:
            matrix[0, :] = 0
        CIRCULANTS[key] = matrix
    return CIRCULANTS[key]


def unsatisfied(descriptors, hard):
    """Checks that fail, layer by layer, with GF(2) circulant products."""
    bits = GF2(hard.reshape(-1, CIRC))
    failed = 0
    layer = GF2.Zeros(CIRC)
    for group, shift, last, staircase in descriptors:
        layer = layer + circulant(shift, staircase) @ bits[group]
        if last:
            failed += int(np.count_nonzero(layer))
            layer = GF2.Zeros(CIRC)
    return failed


def main(argv):
    if len(argv) != 4:
        sys.stderr.write(__doc__)
        return 2
    codes = read_script(argv[1])
    records = {}
    for fields, words in read_blocks(argv[3]):
        if fields[0] == "stream":
            records[(int(fields[1]), int(fields[3]))] = words
    checked = failed = 0
    for fields, words in read_blocks(argv[2]):
        # frame STREAM INDEX SLOT GROUPS
        stream, index, slot, groups = (int(value) for value in fields[1:5])
        name = "stream %d index %d" % (stream, index)
        record = records.get((stream, index))
        if record is None or len(record) < 4:
            print("FAIL %s: no record" % name)
            failed += 1
            continue
        if slot not in codes:
            print("FAIL %s: code slot %d not loaded by the script" % (name, slot))
            failed += 1
            continue
        code = codes[slot]
        n = 16200 if code["short"] else 64800
        if groups * 12 != len(words) or groups * CIRC != n:
            print("FAIL %s: %d words for %d groups of a %d-bit frame" % (name, len(words), groups, n))
            failed += 1
            continue
        lanes = (np.array(words, dtype=np.uint64)[:, None] >> np.arange(32, dtype=np.uint64)) & 1
        hard = lanes.reshape(groups, 12 * 32)[:, :CIRC].reshape(-1).astype(np.uint8)
        status = record[1]
        stop, corrections, bch_fail, error = (status >> 8) & 3, (status >> 10) & 0xF, (status >> 14) & 1, (status >> 16) & 0xF
        # the payload ties the word read back to this frame's record
        bits = record[2] & 0x1FFFF
        payload = np.unpackbits(np.array(record[4:], dtype="<u4").view(np.uint8))[:bits]
        differ = int(np.count_nonzero(payload != hard[:bits])) if bits == code["k_bch"] else -1
        if differ < 0 or differ > (0 if bch_fail else corrections):
            print("FAIL %s: word read back differs from its payload in %d bits" % (name, differ))
            failed += 1
            continue
        if stop != 0 or error != 0 or record[0] >> 27 & 1:
            print("SKIP %s: not reported converged (stop %d, error %d)" % (name, stop, error))
            continue
        count = unsatisfied(code["descriptors"], hard)
        checked += 1
        if count:
            print("FAIL %s: reported converged, %d parity checks fail" % (name, count))
            failed += 1
        else:
            print("PASS %s: every parity check holds" % name)
    print("parity: %d checked, %d failed" % (checked, failed))
    return 0 if checked and not failed else 1


if __name__ == "__main__":
    sys.exit(main(sys.argv))
