#!/usr/bin/env python3
"""Write BCH unit-test vectors from galois.

Frames are encoded systematically with the generator polynomial of
galois.BCH over the fields of doc/datapath.rst, shortened to
N_bch = 360 * k_groups bits, and given chosen error patterns. Where the error
count is at most t the expected output is the encoded codeword itself. Beyond
t, and for a locator with a root in the shortened range, galois.BCH.decode
gives the expected outcome.

galois keeps a k x n generator matrix in every code object, 4 GB for
m = 16, so the codes are built in the non-systematic form, which needs no
second copy of it, one code at a time, after every frame has been drawn.
"""

import argparse
import gc
import sys

import galois
import numpy as np

LANES = 360
SUBSLOTS = 24
N_NORMAL = 64800
N_SHORT = 16200

FIELDS = {
    False: (16, 0x1002D),
    True: (14, 0x40A9),
}

# name: (is_short, k_groups, t)
CODES = {
    "normal_1_2": (False, 90, 12),
    "normal_3_4": (False, 135, 10),
    "normal_9_10": (False, 162, 8),
    "short_1_2": (True, 20, 12),
    "short_8_9": (True, 40, 12),
}


def field_of(is_short):
    m, poly = FIELDS[is_short]
    return galois.GF(2**m, irreducible_poly=poly)


def bch_code(is_short, t):
    m, _ = FIELDS[is_short]
    return galois.BCH(2**m - 1, d=2 * t + 1, extension_field=field_of(is_short), systematic=False)


def encode(bch, message):
    """Systematic codeword: the message, then m(x) x^(n-k) mod g(x)."""
    parity_bits = bch.n - bch.k
    shifted = galois.Poly(message) * galois.Poly.Degrees([parity_bits])
    parity = (shifted % bch.generator_poly).coeffs
    codeword = np.zeros(len(message) + parity_bits, dtype=np.uint8)
    codeword[:len(message)] = np.asarray(message, dtype=np.uint8)
    codeword[len(codeword) - len(parity):] = np.asarray(parity, dtype=np.uint8)
    return codeword


def words_of(bits):
    """Split a bit vector into 360-bit group words, lane l at bit l."""
    bits = np.asarray(bits, dtype=np.uint8)
    words = []
    for start in range(0, len(bits), LANES):
        chunk = bits[start:start + LANES]
        value = 0
        for lane in np.nonzero(chunk)[0]:
            value |= 1 << int(lane)
        words.append(value)
    return words


class Frame:
    def __init__(self, name, is_short, k_groups, k_bch, t, bypass, received, expected, fail, corrections):
        self.name = name
        self.is_short = is_short
        self.k_groups = k_groups
        self.k_bch = k_bch
        self.t = t
        self.bypass = bypass
        self.received = received
        self.expected = expected
        self.fail = fail
        self.corrections = corrections


class CodedFrame:
    """A frame whose random draws are made, encoded once its code is built."""

    def __init__(self, rng, name, code, errors=0, positions=None, virtual=None, overflow=False, pattern=None,
                 t_field=None):
        is_short, k_groups, t = CODES[code]
        m, _ = FIELDS[is_short]
        n_bch = LANES * k_groups
        self.code_key = (is_short, t)
        self.name = name
        self.code = code
        self.virtual = virtual
        self.overflow = overflow
        self.pattern = pattern
        self.t_field = t_field
        self.message = galois.GF2(rng.integers(0, 2, n_bch - m * t))
        if positions is None:
            positions = rng.choice(n_bch, errors, replace=False)
        self.positions = [int(p) for p in positions]

    def finish(self, bch):
        name, virtual, pattern, positions = self.name, self.virtual, self.pattern, self.positions
        is_short, k_groups, t = CODES[self.code]
        n_bch = LANES * k_groups
        k_bch = len(self.message)
        codeword = encode(bch, self.message)
        received = codeword.copy()

        assert len(set(positions)) == len(positions), name
        for p in positions:
            received[p] ^= 1

        # an error at degree D >= N_bch of the unshortened code has the
        # syndromes of x^D mod g(x), which lies in the parity bits
        if virtual is not None:
            for degree in virtual:
                remainder = galois.Poly.Degrees([degree]) % bch.generator_poly
                for d in remainder.nonzero_degrees:
                    received[n_bch - 1 - int(d)] ^= 1

        # a received polynomial of the given degrees added to the codeword
        if pattern is not None:
            for degree in pattern:
                received[n_bch - 1 - int(degree)] ^= 1

        if len(positions) <= t and virtual is None and pattern is None and not self.overflow:
            expected = codeword.copy()
            fail = False
            corrections = len(positions)
        else:
            decoded, count = bch.decode(galois.GF2(received), output="codeword", errors=True)
            if count < 0:
                expected = received.copy()
                fail = True
                corrections = 0
            else:
                expected = np.array(decoded, dtype=np.uint8)
                fail = False
                corrections = int(count)
        t_out = t if self.t_field is None else self.t_field
        return Frame(name, is_short, k_groups, k_bch, t_out, False, received, expected,
                     fail, corrections)


def length_above_t(code):
    """Degrees of m_1 m_3 ... m_(2t-3), whose syndromes are zero up to S_(2t-2) but not S_(2t-1),
    so that Berlekamp-Massey ends with length 2t - 1."""
    is_short, _, t = CODES[code]
    field = field_of(is_short)
    alpha = field.primitive_element
    product = galois.Poly([1], field=galois.GF2)
    for power in range(1, 2 * t - 2, 2):
        product *= (alpha**power).minimal_poly()
    return [int(d) for d in product.nonzero_degrees]


def bypass_frame(rng, name, is_short):
    n = N_SHORT if is_short else N_NORMAL
    k_groups = CODES["short_1_2" if is_short else "normal_1_2"][1]
    t = 12
    m, _ = FIELDS[is_short]
    received = rng.integers(0, 2, n).astype(np.uint8)
    return Frame(name, is_short, k_groups, LANES * k_groups - m * t, t, True, received, received.copy(), False, 0)


def build_frames(rng):
    frames = []
    add = frames.append

    add(CodedFrame(rng, "normal t=12 no error", "normal_1_2", 0))
    add(CodedFrame(rng, "normal t=12 one error", "normal_1_2", 1))
    add(CodedFrame(rng, "normal t=12 exactly t", "normal_1_2", 12))
    n_bch = LANES * CODES["normal_1_2"][1]
    edges = [0, n_bch - 1] + [int(p) for p in rng.choice(np.arange(1, n_bch - 1), 10, replace=False)]
    add(CodedFrame(rng, "normal t=12 first and last", "normal_1_2", positions=edges))
    add(CodedFrame(rng, "normal t=12 first and last, t+1", "normal_1_2",
                    positions=edges + [int(n_bch // 2)], overflow=True))
    add(CodedFrame(rng, "normal t=12 t+1", "normal_1_2", 13, overflow=True))
    add(CodedFrame(rng, "normal t=12 root in shortened range", "normal_1_2",
                    positions=[5, 31000], virtual=[n_bch + 1234]))
    add(CodedFrame(rng, "normal t=8 exactly t", "normal_9_10", 8))
    add(CodedFrame(rng, "normal t=8 t+1", "normal_9_10", 9, overflow=True))
    add(CodedFrame(rng, "normal t=10 five errors", "normal_3_4", 5))
    add(CodedFrame(rng, "normal t=10 exactly t", "normal_3_4", 10))
    add(bypass_frame(rng, "normal bypass", False))
    add(CodedFrame(rng, "normal t=12 locator length above t", "normal_1_2",
                    pattern=length_above_t("normal_1_2")))

    add(CodedFrame(rng, "short t=12 no error", "short_1_2", 0))
    add(CodedFrame(rng, "short t=12 three errors", "short_1_2", 3))
    add(CodedFrame(rng, "short t=12 exactly t", "short_8_9", 12))
    n_short = LANES * CODES["short_1_2"][1]
    short_edges = [0, n_short - 1] + [int(p) for p in rng.choice(np.arange(1, n_short - 1), 10, replace=False)]
    add(CodedFrame(rng, "short t=12 first and last", "short_1_2", positions=short_edges))
    add(CodedFrame(rng, "short t=12 t+1", "short_1_2", 13, overflow=True))
    add(CodedFrame(rng, "short t=12 root in shortened range", "short_8_9",
                    positions=[100], virtual=[LANES * 40 + 77, 16000]))
    add(bypass_frame(rng, "short bypass", True))
    add(CodedFrame(rng, "short t field 15 taken as 12", "short_1_2", 12, t_field=15))

    # back-to-back mix
    names = list(CODES)
    for index in range(10):
        code = names[int(rng.integers(0, len(names)))]
        t = CODES[code][2]
        count = int(rng.integers(0, t + 1))
        add(CodedFrame(rng, f"mixed {index} {code} {count} errors", code, count))
    return frames


def write(frames, out):
    out.write(f"frames {len(frames)}\n")
    for index, frame in enumerate(frames):
        in_words = words_of(frame.received)
        if frame.bypass:
            out_words = words_of(frame.expected)
        else:
            in_words = in_words[:frame.k_groups]
            groups = -(-frame.k_bch // LANES)
            out_words = words_of(frame.expected)[:groups]
        out.write(
            f"frame {index % SUBSLOTS} {index % 8} {int(frame.is_short)} {int(frame.bypass)} "
            f"{frame.k_groups} {frame.k_bch} {frame.t} {int(frame.fail)} {frame.corrections} "
            f"{len(in_words)} {len(out_words)}\n")
        out.write(f"# {frame.name}\n")
        for word in in_words:
            out.write(f"{word:090x}\n")
        for word in out_words:
            out.write(f"{word:090x}\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    frames = build_frames(rng)
    for key in sorted({frame.code_key for frame in frames if isinstance(frame, CodedFrame)}):
        bch = bch_code(*key)
        frames = [frame.finish(bch) if isinstance(frame, CodedFrame) and frame.code_key == key else frame
                  for frame in frames]
        del bch
        gc.collect()
    with open(args.out, "w") as out:
        write(frames, out)
    for index, frame in enumerate(frames):
        outcome = "fail" if frame.fail else f"{frame.corrections} corrected"
        print(f"{index:3d} {frame.name}: {outcome}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
