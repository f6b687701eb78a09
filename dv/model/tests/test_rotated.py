import numpy as np
import pytest

from mgzmodel import bitdi, channel, codes, demap, frame

SIZES = [2, 4, 6, 8]


def full_metric_raw(ts, i, q, w_i, w_q):
    """Per-cell max-log raw metrics with Python integers over the point list."""
    table = demap.labelled_points(ts)
    out = []
    for cell in range(len(i)):
        metric = {label: int(w_i[cell]) * (int(i[cell]) - si) ** 2 + int(w_q[cell]) * (int(q[cell]) - sq) ** 2 for label, (si, sq) in table.items()}
        row = []
        for k in range(ts.bits):
            ones = min(m for label, m in metric.items() if (label >> k) & 1)
            zeros = min(m for label, m in metric.items() if not (label >> k) & 1)
            row.append(ones - zeros)
        out.append(row)
    return np.array(out, dtype=np.int64)


@pytest.mark.parametrize("bits", SIZES)
def test_methods_agree_on_random_cells(bits, rng):
    ts = demap.rotated_table_set("r", bits, 0, 16200)
    count = 3000
    i = rng.integers(-2048, 2048, count)
    q = rng.integers(-2048, 2048, count)
    w_i = rng.integers(0, 256, count)
    w_q = rng.integers(0, 256, count)
    rows = demap.rotated_raw_rows(ts, i, q, w_i, w_q)
    points = demap.rotated_raw_points(ts, i, q, w_i, w_q)
    assert np.array_equal(rows, points)
    assert np.array_equal(demap.rotated_raw_metrics(ts, i, q, w_i, w_q), points)
    # an independent evaluation with Python integers on a sample
    assert np.array_equal(full_metric_raw(ts, i[:40], q[:40], w_i[:40], w_q[:40]), points[:40])


def test_mismatch_raises():
    ts = demap.rotated_table_set("r", 4, 0, 16200)
    broken = demap.rotated_raw_points

    def shifted(*args):
        raw = broken(*args)
        raw[-1, -1] += 1
        return raw

    demap.rotated_raw_points = shifted
    try:
        with pytest.raises(demap.RotatedMismatch):
            demap.rotated_raw_metrics(ts, np.array([5, 700]), np.array([-9, 30]), np.array([3, 4]), np.array([200, 1]))
    finally:
        demap.rotated_raw_points = broken


def test_zero_rotation_labels_as_class_1():
    for bits in SIZES:
        step = demap.qam_step(bits)
        rotated = demap.rotated_table_set("r", bits, 0, 16200, basis=(step, 0, 0, step))
        square = demap.TableSet("s", demap.CLASS_QAM, bits, step=step)
        assert demap.labelled_points(rotated) == demap.labelled_points(square)


def test_q_delay_and_pairing_undo_each_other(rng):
    i = rng.integers(-2048, 2048, 7)
    q = rng.integers(-2048, 2048, 7)
    csi = rng.integers(0, 256, 7)
    sent_i, sent_q = channel.delay_q(i, q)
    # received cell c holds Q of point c - 1, the first one Q of the last point
    assert sent_q[0] == q[-1] and np.array_equal(sent_q[1:], q[:-1])
    paired_i, paired_q, w_i, w_q = frame.pair_rotated(sent_i, sent_q, csi)
    assert np.array_equal(paired_i, i) and np.array_equal(paired_q, q)
    assert np.array_equal(w_i, csi)
    assert np.array_equal(w_q[:-1], csi[1:]) and w_q[-1] == csi[0]


def test_table_check():
    n, k = codes.N_SHORT, 7200
    for bits in SIZES:
        side = 2 ** (bits // 2) - 1
        top = 2047 // side
        inside = demap.rotated_table_set("r", bits, 0, n, basis=(top - 1, -1, 1, -(top - 1)))
        bitdi.check_served(inside, n, k, bitdi.LANE_MEM)
        with pytest.raises(bitdi.TableError):
            bitdi.check_served(inside, n, k, bitdi.LANE_SAT)
        for basis in ((top, -1, 1, top - 1), (1, top - 1, top, 1)):
            wide = demap.rotated_table_set("r", bits, 0, n, basis=basis)
            with pytest.raises(bitdi.TableError):
                bitdi.check_served(wide, n, k, bitdi.LANE_MEM)
    for bits in (3, 10, 12):
        with pytest.raises(bitdi.TableError):
            bitdi.check_served(demap.rotated_table_set("r", bits, 0, 16200, basis=(1, 0, 0, 1)), n, k)


def test_words_hold_the_basis():
    ts = demap.rotated_table_set("r", 6, 17, 16200, basis=(217, -33, 33, -2048))
    words = ts.words()
    assert words[0] == 2 | (6 << 4) | (17 << 16)
    assert words[4] == 217 | ((-33 & 0xFFF) << 12)
    assert words[5] == 33 | (0x800 << 12)
    assert words[1] == 0 and words[6] == 0 and words[7] == 0
