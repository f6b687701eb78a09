import numpy as np
import pytest

from mgzmodel import bitdi, codes, demap

MODULATIONS = ["qpsk", "8psk", "16apsk", "32apsk", "16qam", "64qam", "256qam", "1024qam", "4096qam"]

# DVB-S2 modulation and rate pairs, the same for both frame lengths apart
# from 9/10, which has no short code in the standard
S2_RATES = {
    "qpsk": ["1/4", "1/3", "2/5", "1/2", "3/5", "2/3", "3/4", "4/5", "5/6", "8/9", "9/10"],
    "8psk": ["3/5", "2/3", "3/4", "5/6", "8/9", "9/10"],
    "16apsk": ["2/3", "3/4", "4/5", "5/6", "8/9", "9/10"],
    "32apsk": ["3/4", "4/5", "5/6", "8/9", "9/10"],
}


def served_by_rule(style, modulation, n, k):
    """The served list read independently: sequential and DVB-T2 style need
    no parity tile; DVB-S2 style QPSK needs BITS <= Q <= 135, and the
    column-row styles at most two parity columns and Q <= 72."""
    bits = demap.modulation_bits(modulation)
    q = (n - k) // 360
    if style != "s2":
        return True
    if bits == 2:
        return bits <= q <= 135
    first_parity_column = k // (n // bits)
    return bits - first_parity_column <= 2 and q <= 72


@pytest.mark.parametrize("style", ["sequential", "s2", "t2"])
@pytest.mark.parametrize("modulation", MODULATIONS)
@pytest.mark.parametrize("n,k", [(64800, 32400), (16200, 7200), (16200, 14760)])
def test_deinterleaver_inverts_interleaver(style, modulation, n, k, rng):
    ts = demap.table_set("t", modulation, 0, n, style)
    codeword = rng.integers(0, 2, n, dtype=np.uint8)
    if not served_by_rule(style, modulation, n, k):
        with pytest.raises(bitdi.TableError):
            bitdi.interleave(ts, n, k, codeword)
        return
    cells = bitdi.interleave(ts, n, k, codeword)
    assert cells.shape == (n // ts.bits, ts.bits)
    assert np.array_equal(bitdi.deinterleave(ts, n, k, cells), codeword.astype(np.int8))


@pytest.mark.parametrize("modulation", sorted(S2_RATES))
def test_dvb_s2_pairs_are_served(modulation):
    for rate in S2_RATES[modulation]:
        for short in (False, True):
            if short and rate == "9/10":
                continue
            table = codes.SHORT_CODES if short else codes.NORMAL_CODES
            n = codes.N_SHORT if short else codes.N_NORMAL
            k = table[rate][0]
            ts = demap.table_set("t", modulation, 0, n, "s2")
            bitdi.check_served(ts, n, k)


def test_s2_qpsk_is_sequential():
    ts = demap.table_set("t", "qpsk", 0, 64800, "s2")
    assert ts.mode == demap.MODE_SEQUENTIAL and ts.parity_reorder
    ts = demap.table_set("t", "8psk", 0, 64800, "s2")
    assert ts.mode == demap.MODE_COLUMN_ROW and ts.parity_reorder and ts.columns == 3


def test_column_row_formula():
    ts = demap.table_set("t", "16qam", 0, 64800, "t2")
    positions = bitdi.positions(ts, 64800, 32400)
    nc, nr = ts.columns, ts.rows
    for c in (0, 1, 2, 777, 16199):
        for k in range(4):
            r = c // (nc // 4)
            e = (c % (nc // 4)) * 4 + k
            col = ts.demux[e]
            assert positions[c, k] == col * nr + (r - ts.twist[col]) % nr


def test_parity_reordering():
    ts = demap.table_set("t", "qpsk", 0, 64800, "s2")
    k, q = 32400, 90
    positions = bitdi.positions(ts, 64800, k)
    # sequential: the plain index of cell c bit b is 2c + b
    for natural in (0, k - 1, k, k + 1, k + 89, k + 90, 64799):
        j = natural - k
        expected = natural if natural < k else k + (j % q) * 360 + j // q
        assert positions[natural // 2, natural % 2] == expected
    ts = demap.table_set("t", "8psk", 0, 64800, "s2")
    k, q = 38880, 72
    positions = bitdi.positions(ts, 64800, k)
    # column-row without twist: cell c bit b lands in column D[b], row c
    for c in (0, 5, 21599):
        for b in range(3):
            natural = ts.demux[b] * ts.rows + c
            j = natural - k
            expected = natural if natural < k else k + (j % q) * 360 + j // q
            assert positions[c, b] == expected


def test_unservable_geometry_is_a_table_error():
    ts = demap.table_set("t", "16qam", 0, 64800, "t2")
    ts.columns = 12
    with pytest.raises(bitdi.TableError):
        bitdi.positions(ts, 64800, 32400)
    ts = demap.table_set("t", "16qam", 0, 64800, "t2")
    ts.mode = 2
    with pytest.raises(bitdi.TableError):
        bitdi.positions(ts, 64800, 32400)


def _refused(ts, n, k):
    with pytest.raises(bitdi.TableError):
        bitdi.check_served(ts, n, k)


def test_unserved_table_sets():
    # search class above 5 bits and QAM with odd bits
    ts = demap.table_set("t", "64qam", 0, 64800)
    ts.cls = demap.CLASS_SEARCH
    _refused(ts, 64800, 32400)
    ts = demap.table_set("t", "16qam", 0, 64800)
    ts.bits = 5
    _refused(ts, 64800, 32400)
    ts.cls = 3
    ts.bits = 4
    _refused(ts, 64800, 32400)
    # sequential parity reordering needs BITS <= Q <= 135
    ts = demap.table_set("t", "4096qam", 0, 16200)
    ts.parity_reorder = True
    _refused(ts, 16200, 14760)
    bitdi.check_served(ts, 16200, 7200)
    # column-row: twist at the row count, a demultiplexer that misses a column
    ts = demap.table_set("t", "64qam", 0, 64800, "t2")
    ts.twist[3] = ts.rows
    _refused(ts, 64800, 32400)
    ts = demap.table_set("t", "64qam", 0, 64800, "t2")
    ts.demux[0] = ts.demux[1]
    _refused(ts, 64800, 32400)
    # column-row parity reordering: three parity columns, Q above 72, a
    # twisted parity column
    _refused(demap.table_set("t", "16apsk", 0, 16200, "s2"), 16200, 7200)
    _refused(demap.table_set("t", "8psk", 0, 64800, "s2"), 64800, 32400)
    ts = demap.table_set("t", "8psk", 0, 64800, "s2")
    bitdi.check_served(ts, 64800, 38880)
    ts.twist[2] = 1
    _refused(ts, 64800, 38880)
    # K_GROUPS must be below the group count
    _refused(demap.table_set("t", "qpsk", 0, 16200), 16200, 16200)
