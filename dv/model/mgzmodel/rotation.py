"""Frame error rate of rotated against square 16-QAM with Rayleigh fading
and erasures, through the bit-exact demapper and decoder.

Usage: python3 -m mgzmodel.rotation [--frames 400] [--jobs 2] [--out FILE] [SHARE:ESN0_DB ...]
"""

import argparse
import multiprocessing
import sys
import time

import numpy as np

from . import bitdi, channel, codes, demap, encode, frame, ldpc

CODE = "short_1_2"
CAP = 50
UNIT_WEIGHT = 64
# (share of cells erased, Es/N0 in dB) of each point, around the frame
# error cliffs of a light and a heavy erasure share
POINTS = tuple((0.15, esn0) for esn0 in (9.0, 9.25, 9.5, 9.75, 10.0)) + tuple((0.45, esn0) for esn0 in (17.0, 17.5, 18.0, 19.0, 20.0))
CHUNK = 50


def systems(n):
    """The three 16-QAM table sets compared, in the team's DVB-T2 style."""
    step = demap.qam_step(4)
    square = demap.table_set("class 1", "16qam", 0, n, "t2")
    flat = demap.rotated_table_set("class 2 at 0 degrees", 4, 0, n, "t2", basis=(step, 0, 0, step))
    turned = demap.rotated_table_set("class 2 at 16.8 degrees", 4, 0, n, "t2", angle_deg=16.8)
    return [square, flat, turned]


def received(ts, cell_bits, sigma, amplitude, erased, noise_i, noise_q):
    """Cell words as the engine takes them: each cell faded by its own
    amplitude, equalized, weighted by the amplitude squared, or erased."""
    i, q = demap.modulate(ts, cell_bits)
    if ts.cls == demap.CLASS_ROTATED:
        i, q = channel.delay_q(i, q)
    value_i = np.clip(np.round(i + sigma * noise_i / amplitude), -demap.IQ_MAX, demap.IQ_MAX).astype(np.int64)
    value_q = np.clip(np.round(q + sigma * noise_q / amplitude), -demap.IQ_MAX, demap.IQ_MAX).astype(np.int64)
    weight = np.minimum(np.round(UNIT_WEIGHT * amplitude**2), 255).astype(np.int64)
    value_i[erased] = value_q[erased] = weight[erased] = 0
    return channel.cell_words(value_i, value_q, weight)


def frame_errors(erased_share, esn0_db, frames, seed):
    """Frame errors of each system at one Es/N0, on the same data, fades,
    erasures and noise."""
    code = codes.get_code(CODE)
    plans = ldpc.plan_layers(code)
    tables = systems(code.n)
    settings = []
    for ts in tables:
        sigma = channel.sigma_for(ts, esn0_db)
        ts.shift = demap.choose_shift(ts, sigma, UNIT_WEIGHT)
        settings.append((sigma, demap.noise_setting(ts, sigma, UNIT_WEIGHT)))
    rng = np.random.default_rng(seed)
    cells = code.n // 4
    errors = [0] * len(tables)
    done = 0
    while done < frames:
        count = min(CHUNK, frames - done)
        info = rng.integers(0, 2, (count, code.k), dtype=np.uint8)
        words = np.array([encode.ldpc_encode(code, row) for row in info])
        amplitude = np.sqrt((rng.standard_normal((count, cells)) ** 2 + rng.standard_normal((count, cells)) ** 2) / 2.0)
        erased = rng.random((count, cells)) < erased_share
        noise_i = rng.standard_normal((count, cells))
        noise_q = rng.standard_normal((count, cells))
        for number, (ts, (sigma, noise_scale)) in enumerate(zip(tables, settings)):
            llr = np.zeros(words.shape, dtype=np.int16)
            for m in range(count):
                cell_bits = bitdi.interleave(ts, code.n, code.k, words[m])
                sent = received(ts, cell_bits, sigma, amplitude[m], erased[m], noise_i[m], noise_q[m])
                item = frame.Frame(stream=0, index=0, code=code, tables=ts, cells=sent, noise_scale=noise_scale)
                llr[m] = frame.channel_llrs(item)
            result = ldpc.decode(code, llr, CAP, plans=plans)
            errors[number] += int((result.hard != words).any(axis=1).sum())
        done += count
    return errors


def _point(job):
    return frame_errors(*job)


def main(argv):
    parser = argparse.ArgumentParser()
    parser.add_argument("--frames", type=int, default=400)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--out")
    parser.add_argument("points", nargs="*", help="SHARE:ESN0_DB, by default the built-in points")
    args = parser.parse_args(argv[1:])
    points = [tuple(float(v) for v in text.split(":")) for text in args.points] or list(POINTS)
    start = time.time()
    work = [(share, esn0, args.frames, 3000 + n) for n, (share, esn0) in enumerate(points)]
    if args.jobs > 1:
        with multiprocessing.Pool(args.jobs) as pool:
            results = pool.map(_point, work)
    else:
        results = [_point(job) for job in work]
    names = [ts.name for ts in systems(codes.get_code(CODE).n)]
    header = "| erased | Es/N0 (dB) | " + " | ".join(names) + " |"
    lines = [
        "%s, 16-QAM, %d frames a point, cap %d, weight %d at unit power" % (CODE, args.frames, CAP, UNIT_WEIGHT),
        "",
        header,
        "|" + " --- |" * (len(names) + 2),
    ]
    for (share, esn0), errors in zip(points, results):
        cells = ["%.3f (%d)" % (count / args.frames, count) for count in errors]
        lines.append("| %.0f%% | %.2f | " % (100 * share, esn0) + " | ".join(cells) + " |")
    lines += ["", "frame error rate (frame errors); %.0f s on %d jobs" % (time.time() - start, args.jobs)]
    print("\n".join(lines))
    if args.out:
        with open(args.out, "w") as handle:
            handle.write("# written by mgzmodel.rotation\n" + "\n".join(lines) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
