#!/usr/bin/env python3
"""Write syndrome sets for the Berlekamp-Massey unit test.

The syndromes are drawn directly, not computed from a received word, so that
the linear complexity L of S_1 .. S_2t can exceed t. L and the connection
polynomial come from a textbook Berlekamp-Massey over galois fields, checked
against galois.berlekamp_massey where that function applies.
"""

import argparse
import sys

import galois
import numpy as np

T_MAX = 12
SYN_COUNT = 2 * T_MAX

FIELDS = {
    False: (16, 0x1002D),
    True: (14, 0x40A9),
}


def massey(field, sequence):
    """Length L and connection polynomial C (C[0] = 1) of the shortest LFSR."""
    connection = [field(1)]
    previous = [field(1)]
    length = 0
    shift = 1
    last_discrepancy = field(1)
    for n, value in enumerate(sequence):
        discrepancy = value
        for i in range(1, min(length, len(connection) - 1) + 1):
            discrepancy = discrepancy + connection[i] * sequence[n - i]
        if discrepancy == 0:
            shift += 1
            continue
        scale = discrepancy / last_discrepancy
        update = [field(0)] * shift + [scale * c for c in previous]
        size = max(len(connection), len(update))
        padded = connection + [field(0)] * (size - len(connection))
        update = update + [field(0)] * (size - len(update))
        next_connection = [a - b for a, b in zip(padded, update)]
        if 2 * length <= n:
            previous = connection
            length = n + 1 - length
            last_discrepancy = discrepancy
            shift = 1
        else:
            shift += 1
        connection = next_connection
    return length, connection


def lfsr_sequence(field, rng, length, count):
    """count terms of a random LFSR of the given length with a nonzero start."""
    taps = [field(int(v)) for v in rng.integers(1, field.order, length)]
    terms = [field(int(v)) for v in rng.integers(1, field.order, length)]
    while len(terms) < count:
        terms.append(sum((taps[i] * terms[-1 - i] for i in range(length)), field(0)))
    return terms[:count]


def cases(rng):
    for is_short in (False, True):
        m, poly = FIELDS[is_short]
        field = galois.GF(2**m, irreducible_poly=poly)
        for t in (12, 10, 8, 3):
            count = 2 * t
            # random syndromes, L near t
            for _ in range(6):
                yield is_short, t, field, [field(int(v)) for v in rng.integers(0, field.order, count)]
            # every length from 1 to t from a random LFSR
            for length in range(1, t + 1):
                yield is_short, t, field, lfsr_sequence(field, rng, length, count)
            # leading zeros, so L = 2t - zeros, above t for fewer than t zeros
            for zeros in range(count):
                tail = [field(int(v)) for v in rng.integers(1, field.order, count - zeros)]
                yield is_short, t, field, [field(0)] * zeros + tail
            yield is_short, t, field, [field(0)] * count


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    lines = []
    above = 0
    for is_short, t, field, sequence in cases(rng):
        length, connection = massey(field, sequence)
        if sequence[0] != 0 and length <= t:
            reference = galois.berlekamp_massey(field(sequence), output="connection")
            ours = galois.Poly(connection[::-1], field=field)
            if ours != reference:
                print(f"connection differs from galois for {sequence}", file=sys.stderr)
                return 1
        # zero pattern of C_0 .. C_t, which the scaled locator must share
        pattern = 0
        for j in range(min(len(connection), t + 1)):
            if connection[j] != 0:
                pattern |= 1 << j
        if length > t:
            above += 1
        syndromes = [int(v) for v in sequence] + [0] * (SYN_COUNT - len(sequence))
        lines.append(f"{int(is_short)} {t} {length} {pattern:x} " + " ".join(f"{s:x}" for s in syndromes))
    with open(args.out, "w") as out:
        out.write(f"cases {len(lines)}\n")
        for line in lines:
            out.write(line + "\n")
    print(f"{len(lines)} syndrome sets, {above} with L above t")
    return 0


if __name__ == "__main__":
    sys.exit(main())
