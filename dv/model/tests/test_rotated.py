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


def limit_bases(bits):
    """Bases on the table check's bound, and degenerate ones."""
    side = 2 ** (bits // 2) - 1
    top = 2047 // side
    tilt = (top * 24) // 25
    return [
        (top, 0, 0, top),
        (-top, 0, 0, -top),
        (tilt, -(top - tilt), top - tilt, tilt),
        (-(top - tilt), -tilt, tilt, -(top - tilt)),
        (top // 2, top - top // 2, -(top - top // 2), -(top // 2)),
        (top, 0, top, 0),
        (0, 0, 0, 0),
    ]


def extreme_cells():
    values = [-2048, -2047, -1, 0, 1, 2047]
    weights = [0, 1, 254, 255]
    grid = np.array([(i, q, wi, wq) for i in values for q in values for wi in weights for wq in weights], dtype=np.int64)
    return grid.T


@pytest.mark.parametrize("bits", SIZES)
def test_methods_agree_at_the_extremes(bits):
    i, q, w_i, w_q = extreme_cells()
    for basis in limit_bases(bits):
        ts = demap.rotated_table_set("r", bits, 0, 16200, basis=basis)
        assert demap.basis_in_range(bits, basis)
        rows = demap.rotated_raw_rows(ts, i, q, w_i, w_q)
        points = demap.rotated_raw_points(ts, i, q, w_i, w_q)
        assert np.array_equal(rows, points), basis
        # widths of the datapath: full metric 33 bits unsigned, raw 34 bits signed
        point_i, point_q = np.array(list(demap.labelled_points(ts).values())).T
        largest = w_i[:, None] * (i[:, None] - point_i) ** 2 + w_q[:, None] * (q[:, None] - point_q) ** 2
        assert largest.max() < 2**33
        assert np.abs(points).max() < 2**33
        # both weights zero leave nothing to decide
        assert not points[(w_i == 0) & (w_q == 0)].any()


@pytest.mark.parametrize("bits", SIZES)
def test_methods_agree_outside_the_bound(bits, rng):
    # the table check refuses these, but the arithmetic still holds in int64
    i, q, w_i, w_q = extreme_cells()
    for basis in ((-2048, -2048, -2048, -2048), (2047, -2048, 2047, 2047)):
        ts = demap.rotated_table_set("r", bits, 0, 16200, basis=basis)
        assert np.array_equal(demap.rotated_raw_rows(ts, i, q, w_i, w_q), demap.rotated_raw_points(ts, i, q, w_i, w_q))


@pytest.mark.parametrize("bits", SIZES)
def test_ties_on_the_thresholds(bits):
    # with zero rotation, Q on an even multiple of the step puts K(a) on a
    # threshold, so two columns of a row give the same minimum
    step = demap.qam_step(bits)
    side = 2 ** (bits // 2) - 1
    ts = demap.rotated_table_set("r", bits, 0, 16200, basis=(step, 0, 0, step))
    even = np.arange(-(side - 1), side, 2) * step
    i = np.repeat(even, len(even))
    q = np.tile(even, len(even))
    w = np.full(len(i), 255)
    _, r, x, f, g = demap._rotated_terms(ts, i, q, w, w)
    j = np.arange(-(2 ** (bits // 2 - 1) - 1), 2 ** (bits // 2 - 1))
    key = demap.rotated_levels(bits // 2)[:, None] * x[None, :] - 2 * g[None, :]
    assert (key[:, None, :] == -4 * j[None, :, None] * r[None, None, :]).any()
    raw = demap.rotated_raw_metrics(ts, i, q, w, w)
    assert np.array_equal(raw, full_metric_raw(ts, i, q, w, w))


@pytest.mark.parametrize("bits", SIZES)
def test_one_zero_weight(bits, rng):
    ts = demap.rotated_table_set("r", bits, 0, 16200)
    count = 1000
    i = rng.integers(-2048, 2048, count)
    q = rng.integers(-2048, 2048, count)
    weight = rng.integers(1, 256, count)
    zero = np.zeros(count, dtype=np.int64)
    for w_i, w_q in ((weight, zero), (zero, weight), (zero, zero)):
        assert np.array_equal(demap.rotated_raw_rows(ts, i, q, w_i, w_q), demap.rotated_raw_points(ts, i, q, w_i, w_q))
    # with no rotation a zero weight leaves that axis's bits at 0
    step = demap.qam_step(bits)
    flat = demap.rotated_table_set("r", bits, 0, 16200, basis=(step, 0, 0, step))
    no_q = demap.rotated_raw_metrics(flat, i, q, weight, zero)
    assert not no_q[:, 1::2].any() and no_q[:, 0::2].any()
    no_i = demap.rotated_raw_metrics(flat, i, q, zero, weight)
    assert not no_i[:, 0::2].any() and no_i[:, 1::2].any()


@pytest.mark.parametrize("bits", SIZES)
def test_zero_rotation_signs_match_class_1(bits, rng):
    step = demap.qam_step(bits)
    square = demap.TableSet("s", demap.CLASS_QAM, bits, step=step, shift=10)
    flat = demap.rotated_table_set("r", bits, 18, 16200, basis=(step, 0, 0, step))
    cell_bits = rng.integers(0, 2, (3000, bits), dtype=np.uint8)
    sigma = channel.sigma_for(square, 12.0)
    i, q, csi = channel.transmit(square, cell_bits, sigma, rng, rng.integers(1, 256, 3000))
    assert np.array_equal(np.sign(demap.raw_metrics(square, i, q)), np.sign(demap.raw_metrics(flat, i, q, csi, csi)))
    one = demap.demap(square, i, q, csi, 0x4000)
    two = demap.demap(flat, i, q, csi, 0x4000, csi)
    both = (one != 0) & (two != 0)
    assert both.mean() > 0.9
    assert np.array_equal(np.sign(one[both]), np.sign(two[both]))


def test_weighting_uses_the_noise_scale_alone():
    ts = demap.rotated_table_set("r", 2, 4, 16200, basis=(1000, 0, 0, 1000))
    i = np.array([1, 0, -3, 0])
    q = np.array([0, 0, 0, 0])
    raw = demap.rotated_raw_metrics(ts, i, q, np.array([1, 1, 1, 200]), np.array([1, 1, 1, 200]))
    # bit 0: (1 + 1000)**2 - (1 - 1000)**2 = 4000 per unit of I
    assert raw[:, 0].tolist() == [4000, 0, -12000, 0]
    llr = demap.demap(ts, i, q, np.array([1, 1, 1, 200]), 3, np.array([1, 1, 1, 200]))
    # 4000 * 3 = 12000 -> (12000 + 8) >> 4 = 750 -> 31, whatever the weight
    assert llr[:, 0].tolist() == [31, 0, -31, 0]
    small = demap.round_and_saturate(np.array([[24], [-8], [7]], dtype=np.int64), np.array([1, 1, 1]), 4)
    assert small[:, 0].tolist() == [2, -1, 0]


def test_noiseless_rotated_cells_demap_to_their_bits(rng):
    for bits in SIZES:
        ts = demap.rotated_table_set("r", bits, 40, 16200)
        cell_bits = rng.integers(0, 2, (2000, bits), dtype=np.uint8)
        i, q = demap.modulate(ts, cell_bits)
        llr = demap.demap(ts, i, q, np.full(len(i), 255), 0xFFFF, np.full(len(i), 255))
        assert np.all((llr < 0) == (cell_bits == 1))


def _frame(ts, cells, lane=frame.LANE_MEM):
    return frame.Frame(stream=0, index=0, code=codes.get_code("short_1_2"), tables=ts, cells=cells, noise_scale=0x300, lane=lane, cap=4)


def test_frame_pairs_memory_cells(rng):
    code = codes.get_code("short_1_2")
    ts = demap.rotated_table_set("r", 4, 30, code.n, "t2")
    count = code.n // 4
    sent = channel.cell_words(rng.integers(-2048, 2048, count), rng.integers(-2048, 2048, count), rng.integers(0, 256, count))
    i, q, csi = channel.unpack_cells(sent)
    cell_llr = demap.demap(ts, i, np.roll(q, -1), csi, 0x300, np.roll(csi, -1))
    expected = bitdi.deinterleave(ts, code.n, code.k, cell_llr)
    assert np.array_equal(frame.channel_llrs(_frame(ts, sent)), expected)
    unpaired = bitdi.deinterleave(ts, code.n, code.k, demap.demap(ts, i, q, csi, 0x300, csi))
    assert not np.array_equal(expected, unpaired)
    # satellite frames of class 2 end with TABLE, a wrong count with CELL_COUNT
    assert frame.run(_frame(ts, sent, frame.LANE_SAT)).error == frame.ERR_TABLE
    wide = demap.rotated_table_set("r", 4, 30, code.n, "t2", basis=(683, 0, 0, 682))
    assert frame.run(_frame(wide, sent)).error == frame.ERR_TABLE
    assert frame.run(_frame(wide, sent[:-1])).error == frame.ERR_CELL_COUNT
    assert frame.run(_frame(ts, sent[:-1], frame.LANE_SAT)).error == frame.ERR_CELL_COUNT


def test_transmitter_delays_q(rng):
    ts = demap.rotated_table_set("r", 6, 0, 16200)
    cell_bits = rng.integers(0, 2, (50, 6), dtype=np.uint8)
    i, q = demap.modulate(ts, cell_bits)
    sent_i, sent_q, weights = channel.transmit(ts, cell_bits, 0.0, rng, 77)
    assert np.array_equal(sent_i, i) and np.array_equal(sent_q, np.roll(q, 1))
    assert (weights == 77).all()


def test_words_read_back():
    for ts in (
        demap.rotated_table_set("r", 8, 33, 64800, "t2", basis=(-2048, 2047, 5, -7)),
        demap.table_set("s", "16apsk", 12, 16200, "s2"),
        demap.table_set("q", "64qam", 9, 64800, "t2"),
    ):
        back = demap.from_words(ts.words())
        assert back.words() == ts.words()
        assert (back.cls, back.bits, back.shift, back.basis) == (ts.cls, ts.bits, ts.shift, ts.basis)
