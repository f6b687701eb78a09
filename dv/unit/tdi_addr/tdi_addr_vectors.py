#!/usr/bin/env python3
"""Write the address generator bench's jobs and expected FEC buffer addresses.

Usage: tdi_addr_vectors.py --seed N --out FILE

The expected addresses come from the model: L_r(q) from cell_addresses() and
the column, row and stride rule from read_out(), applied to a buffer whose
cell (c, row) holds its own address c * stride + row.
"""

import argparse
import itertools
import random
import sys
from pathlib import Path

import numpy as np

MODEL_DIR = Path(__file__).resolve().parents[2] / "model"
sys.path.insert(0, str(MODEL_DIR))

from mgzmodel import timeinterleave as ti  # noqa: E402

REG_MAX = 14
PERM_W = 4
FEC_CELLS = 32768
N_NORMAL = 64800
N_SHORT = 16200
LEGAL_BITS = (2, 3, 4, 5, 6, 8, 9, 10, 12)


def skipped_first_shifts(n_cells, n_fec):
    """Indices r whose P(r) comes from the counter after a skipped candidate."""
    n_d = ti.n_d_for(n_cells)
    out = []
    counter = 0
    r = 0
    previous_skipped = False
    while r < n_fec and counter < 2**n_d:
        value = ti.p_candidate(n_d, counter)
        counter += 1
        if value >= n_cells:
            previous_skipped = True
            continue
        if previous_skipped:
            out.append(r)
        previous_skipped = False
        r += 1
    return out


def top_tap_generator(n_d, rng):
    """A maximal generator whose taps include the register's top bit, which
    none of the team's has, with a shuffled permutation."""
    bits = n_d - 1
    top = bits - 1
    for count in range(2, bits + 1):
        for others in itertools.combinations(range(1, top), count - 2):
            taps = 1 | (1 << top) | sum(1 << b for b in others)
            if ti.register_period(bits, taps) == 2**bits - 1:
                permutation = list(range(bits))
                rng.shuffle(permutation)
                return ti.Generator(n_d, taps, tuple(permutation))
    raise SystemExit("no maximal taps with the top bit for N_d = %d" % n_d)


def expected(generator, n_cells, shift, cols, stride):
    """FEC buffer cell addresses of q = 0 .. N_cells - 1."""
    addresses = ti.cell_addresses(generator, n_cells, shift)
    # the generator's own stepping rule must give the same L_0
    stepped = np.array(ti.l0_two_ahead(generator, n_cells)) + shift
    stepped = np.where(stepped >= n_cells, stepped - n_cells, stepped)
    if not np.array_equal(stepped, addresses):
        raise SystemExit("two-ahead stepping disagrees with L_0 at N_cells = %d" % n_cells)
    n_r = n_cells // cols
    buffer = np.arange(cols * stride, dtype=np.int64).reshape(cols, stride)
    return ti.read_out(buffer, n_r, addresses)


def job_words(generator, rng, dirty):
    """Tap and permutation words; unused bits hold junk when dirty."""
    bits = generator.register_bits
    taps = generator.taps
    perm = list(generator.permutation) + [0] * (REG_MAX - bits)
    if dirty:
        taps |= rng.randrange(2 ** (REG_MAX - bits)) << bits
        for j in range(bits, REG_MAX):
            perm[j] = rng.randrange(2**PERM_W)
    word = 0
    for j, source in enumerate(perm):
        word |= source << (PERM_W * j)
    return taps, word


def cases(rng):
    """(name, N_cells, N_FEC, COLS, shift, next percentage, generator or
    None for the team's)."""
    out = []
    paces = (100, 100, 60, 25)

    # DVB-T2 FEC blocks: COLS 5 and 1, and 8 where it divides N_cells
    for frame, n in (("normal", N_NORMAL), ("short", N_SHORT)):
        for bits in ti.T2_BITS:
            n_cells = n // bits
            top = min(ti.MAX_N_FEC, ti.MAX_TI_CELLS // n_cells)
            for cols in (5, 1, 8):
                if n_cells % cols:
                    continue
                n_fec = min(top, ti.MAX_COLUMNS // cols)
                if cols == 1:
                    n_fec = rng.randint(1, n_fec)
                all_shifts = ti.shifts(n_cells, n_fec)
                picks = [("p0", 0), ("plast", n_fec - 1)]
                skipped = skipped_first_shifts(n_cells, n_fec)
                if skipped:
                    picks.append(("pskip", skipped[0]))
                    other = rng.choice(skipped)
                    if other != skipped[0]:
                        picks.append(("pskip", other))
                else:
                    # past the legal N_FEC, for the value alone
                    r = skipped_first_shifts(n_cells, 2**ti.n_d_for(n_cells))[0]
                    all_shifts = ti.shifts(n_cells, r + 1)
                    picks.append(("pfar", r))
                for label, r in picks:
                    pace = rng.choice(paces) if cols != 5 else 100
                    name = "%s_b%d_c%d_%s%d" % (frame, bits, cols, label, r)
                    out.append((name, n_cells, n_fec, cols, all_shifts[r], pace, None))
                name = "%s_b%d_c%d_wrap" % (frame, bits, cols)
                out.append((name, n_cells, n_fec, cols, n_cells - 1, rng.choice(paces[2:]), None))

    # the other legal BITS, each N_d among them
    for frame, n in (("normal", N_NORMAL), ("short", N_SHORT)):
        for bits in LEGAL_BITS:
            if bits in ti.T2_BITS:
                continue
            n_cells = n // bits
            cols = 5 if n_cells % 5 == 0 else 1
            n_fec = min(ti.MAX_N_FEC, ti.MAX_TI_CELLS // n_cells, ti.MAX_COLUMNS // cols)
            n_fec = rng.randint(1, n_fec)
            shift = rng.choice(ti.shifts(n_cells, n_fec))
            name = "%s_b%d_c%d_any" % (frame, bits, cols)
            out.append((name, n_cells, n_fec, cols, shift, rng.choice(paces), None))

    # one above a power of two: every other odd candidate is skipped
    for n_d in ti.N_D_RANGE:
        n_cells = 2 ** (n_d - 1) + 1
        out.append(("edge_nd%d" % n_d, n_cells, 1, 1, rng.randrange(n_cells), 100, None))
        # no candidate skipped; 2^15 cells do not fit the job's cell count
        if n_d < ti.N_D_RANGE[-1]:
            out.append(("power_nd%d" % n_d, 2**n_d, 1, 1, 0, 40, None))

    # generators other than the team's, the top tap set
    t2_sizes = sorted(set(ti.T2_N_CELLS.values()))
    for n_d in ti.N_D_RANGE:
        generator = top_tap_generator(n_d, rng)
        n_cells = max(n for n in t2_sizes if ti.n_d_for(n) == n_d)
        n_fec = min(ti.MAX_N_FEC, ti.MAX_TI_CELLS // n_cells, ti.MAX_COLUMNS // 5)
        shift = rng.choice(ti.shifts(n_cells, n_fec))
        out.append(("toptap_nd%d" % n_d, n_cells, n_fec, 5, shift, 100, generator))
        n_cells = 2 ** (n_d - 1) + 1 + rng.randrange(2 ** (n_d - 2))
        out.append(("toptap_any_nd%d" % n_d, n_cells, 1, 1, rng.randrange(n_cells), 60, generator))
    return out


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rng = random.Random(args.seed)

    lines = []
    chosen = cases(rng)
    seen_nd = set()
    for index, (name, n_cells, n_fec, cols, shift, pace, generator) in enumerate(chosen):
        if generator is None:
            generator = ti.TEAM_GENERATORS[ti.n_d_for(n_cells)]
            seen_nd.add(generator.n_d)
        ti.check_generator(generator)
        stride = ti.Layout(n_cells, n_fec, cols).rows
        if cols * stride > FEC_CELLS:
            raise SystemExit("case %s needs %d cells of FEC buffer" % (name, cols * stride))
        taps, perm = job_words(generator, rng, dirty=index % 2 == 1)
        addresses = expected(generator, n_cells, shift, cols, stride)
        lines.append(
            "case %s %d %d %x %x %d %d %d %d %d"
            % (name, generator.n_d, n_cells, taps, perm, cols, n_cells // cols, stride, shift, pace)
        )
        lines.extend("%x" % a for a in addresses)
    if seen_nd != set(ti.N_D_RANGE):
        raise SystemExit("N_d %s not covered" % sorted(set(ti.N_D_RANGE) - seen_nd))

    with open(args.out, "w") as out:
        out.write("cases %d\n" % len(chosen))
        out.write("\n".join(lines) + "\n")
    print("%d cases, %d addresses" % (len(chosen), len(lines) - len(chosen)))


if __name__ == "__main__":
    main()
