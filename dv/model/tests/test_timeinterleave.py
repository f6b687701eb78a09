from functools import lru_cache

import numpy as np
import pytest

from mgzmodel import timeinterleave as ti

N_D = list(ti.N_D_RANGE)

# FEC block sizes of the DVB-T2 modulations and their N_d
T2_SIZES = {
    (64800, 2): (32400, 15),
    (64800, 4): (16200, 14),
    (64800, 6): (10800, 14),
    (64800, 8): (8100, 13),
    (16200, 2): (8100, 13),
    (16200, 4): (4050, 12),
    (16200, 6): (2700, 12),
    (16200, 8): (2025, 11),
}


@lru_cache(maxsize=None)
def bit_list_candidates(generator):
    """Candidates of a full period from the register held as a list of bits,
    index 0 first, written apart from the model's integer form."""
    bits = generator.n_d - 1
    register = [0] * bits
    out = []
    for i in range(2**generator.n_d):
        if i == 2:
            register = [1] + [0] * (bits - 1)
        elif i > 2:
            feedback = 0
            for b in range(bits):
                if generator.taps >> b & 1:
                    feedback ^= register[b]
            register = register[1:] + [feedback]
        low = sum(register[source] << j for j, source in enumerate(generator.permutation))
        out.append((i % 2) * 2**bits + low)
    return tuple(out)


def reversed_counter(n_d, counter):
    return int(format(counter, "0%db" % n_d)[::-1], 2)


def n_cells_cases():
    cases = set(size for size, _ in T2_SIZES.values())
    for n_d in N_D:
        cases |= {2 ** (n_d - 1) + 1, 2**n_d}
    return sorted(cases)


def test_dvb_t2_sizes():
    assert ti.T2_N_CELLS == {key: value[0] for key, value in T2_SIZES.items()}
    for n_cells, n_d in T2_SIZES.values():
        assert ti.n_d_for(n_cells) == n_d
    assert sorted({n_d for _, n_d in T2_SIZES.values()}) == N_D == sorted(ti.TEAM_GENERATORS)


@pytest.mark.parametrize("n_d", N_D)
def test_team_taps_are_maximal_and_found_by_search(n_d):
    generator = ti.TEAM_GENERATORS[n_d]
    bits = n_d - 1
    assert generator.n_d == n_d
    assert ti.register_period(bits, generator.taps) == 2**bits - 1
    assert ti.find_maximal_taps(n_d) == generator.taps


@pytest.mark.parametrize("n_d", N_D)
def test_team_permutation_is_not_trivial(n_d):
    permutation = list(ti.TEAM_GENERATORS[n_d].permutation)
    assert sorted(permutation) == list(range(n_d - 1))
    assert permutation != list(range(n_d - 1))
    inverse = [permutation.index(j) for j in range(n_d - 1)]
    assert inverse != permutation


@pytest.mark.parametrize("n_d", N_D)
def test_full_period_is_a_permutation(n_d):
    generator = ti.TEAM_GENERATORS[n_d]
    values = ti.candidates(generator)
    assert values.tolist() == list(bit_list_candidates(generator))
    assert values[0] == 0 and values[1] == 2 ** (n_d - 1)
    assert sorted(values.tolist()) == list(range(2**n_d))
    ti.check_generator(generator)


@pytest.mark.parametrize("n_cells", n_cells_cases())
def test_skipped_sequence_is_a_permutation(n_cells):
    generator = ti.TEAM_GENERATORS[ti.n_d_for(n_cells)]
    stepped = ti.l0_two_ahead(generator, n_cells)
    assert sorted(stepped) == list(range(n_cells))
    assert stepped == ti.l0(generator, n_cells).tolist()
    assert stepped == [value for value in bit_list_candidates(generator) if value < n_cells]


@pytest.mark.slow
@pytest.mark.parametrize("n_d", N_D)
def test_skipped_sequence_is_a_permutation_for_every_n_cells(n_d):
    values = np.array(bit_list_candidates(ti.TEAM_GENERATORS[n_d]))
    for n_cells in range(2 ** (n_d - 1) + 1, 2**n_d + 1):
        kept = values[values < n_cells]
        assert kept.size == n_cells
        assert np.array_equal(np.sort(kept), np.arange(n_cells)), n_cells


def test_non_maximal_taps_are_refused():
    generator = ti.Generator(11, 0x0003, ti.TEAM_GENERATORS[11].permutation)
    assert ti.register_period(10, 0x0003) != 2**10 - 1
    with pytest.raises(ti.TableError, match="never come out"):
        ti.check_generator(generator)
    with pytest.raises(ti.TableError):
        ti.l0(generator, 2025)


def test_bad_taps_and_permutations_are_refused():
    permutation = ti.TEAM_GENERATORS[11].permutation
    with pytest.raises(ti.TableError, match="taps"):
        ti.check_generator(ti.Generator(11, 0x0008, permutation))
    with pytest.raises(ti.TableError, match="taps"):
        ti.check_generator(ti.Generator(11, 0x0409, permutation))
    with pytest.raises(ti.TableError, match="permutation"):
        ti.check_generator(ti.Generator(11, 0x0009, (0,) * 10))


def test_shifts_of_normal_64qam():
    assert ti.shifts(10800, 4) == [0, 8192, 4096, 2048]
    assert ti.shifts(10800, 7) == [0, 8192, 4096, 2048, 10240, 6144, 1024]


@pytest.mark.parametrize("n_cells", n_cells_cases())
def test_shifts_skip_as_bit_reversed_counter(n_cells):
    n_d = ti.n_d_for(n_cells)
    expected = [reversed_counter(n_d, k) for k in range(2**n_d)]
    expected = [value for value in expected if value < n_cells][: ti.MAX_N_FEC]
    assert ti.shifts(n_cells, ti.MAX_N_FEC) == expected
    assert len(set(expected)) == ti.MAX_N_FEC


@pytest.mark.parametrize("n_cells", sorted(set(size for size, _ in T2_SIZES.values())))
def test_every_t2_size_skips_shift_candidates(n_cells):
    n_d = ti.n_d_for(n_cells)
    counters = [k for k in range(2**n_d) if reversed_counter(n_d, k) < n_cells]
    skipped = set(range(counters[ti.MAX_N_FEC - 1])) - set(counters)
    assert skipped, "no P candidate skipped before FEC block %d" % (ti.MAX_N_FEC - 1)


@pytest.mark.parametrize("n_cells", n_cells_cases())
def test_shift_counter_at_admission(n_cells):
    expected = ti.shifts(n_cells, ti.MAX_N_FEC)
    counter = ti.ShiftCounter(n_cells)
    most_steps = 0
    for r, shift in enumerate(expected):
        # every third FEC block leaves as an error frame, without admission,
        # and every other one is withdrawn once and admitted again
        if r % 3 != 2:
            assert counter.admit() == shift
            most_steps = max(most_steps, counter.steps)
            if r % 2:
                assert counter.admit() == shift
        assert counter.leave() == shift
        most_steps = max(most_steps, counter.steps)
    assert most_steps <= 2
    if n_cells < 2 ** ti.n_d_for(n_cells):
        assert most_steps == 2


def test_shift_counter_error_frames_keep_order():
    counter = ti.ShiftCounter(10800)
    assert [counter.leave() for _ in range(4)] == [0, 8192, 4096, 2048]
    assert counter.admit() == 10240


@pytest.mark.parametrize("n_cells", n_cells_cases())
def test_cell_addresses(n_cells):
    generator = ti.TEAM_GENERATORS[ti.n_d_for(n_cells)]
    base = ti.l0(generator, n_cells)
    for shift in (0, 1, n_cells // 2, n_cells - 1):
        addresses = ti.cell_addresses(generator, n_cells, shift)
        assert np.array_equal(addresses, (base + shift) % n_cells)
        assert np.array_equal(np.sort(addresses), np.arange(n_cells))
    with pytest.raises(ti.TableError):
        ti.cell_addresses(generator, n_cells, n_cells)


def test_cell_interleaver_places_cell_q_at_l_r():
    generator = ti.TEAM_GENERATORS[11]
    block = np.arange(2025)
    shift = ti.shifts(2025, 3)[2]
    out = ti.cell_interleave(block, generator, shift)
    addresses = ti.cell_addresses(generator, 2025, shift)
    for q in (0, 1, 2, 1000, 2024):
        assert out[addresses[q]] == q


def test_time_interleaver_matrix():
    # two FEC blocks of four cells in two columns each, N_r = 2 and N_c = 4
    blocks = np.array([[0, 1, 2, 3], [10, 11, 12, 13]])
    assert ti.time_interleave(blocks, 2).tolist() == [0, 2, 10, 12, 1, 3, 11, 13]
    assert ti.time_interleave(blocks, 1).tolist() == [0, 10, 1, 11, 2, 12, 3, 13]
    assert ti.time_interleave(blocks, 4).tolist() == [0, 1, 2, 3, 10, 11, 12, 13]


def round_trip(n_cells, n_fec, cols, rng, buffer_bytes=None):
    blocks = rng.integers(0, 2**32, (n_fec, n_cells), dtype=np.int64)
    stream = ti.transmit(blocks, cols=cols)
    assert stream.size == n_fec * n_cells
    assert not np.array_equal(stream, blocks.reshape(-1))
    out, buffer = ti.receive(stream, n_cells, n_fec, cols=cols, buffer_bytes=buffer_bytes)
    assert np.array_equal(out, blocks)
    layout = ti.Layout(n_cells, n_fec, cols)
    assert (buffer.bytes_written, buffer.bytes_read) == layout.traffic()
    return layout


@pytest.mark.parametrize("cols", [5, 1])
@pytest.mark.parametrize("n_fec", [1, 2, 3, 7])
@pytest.mark.parametrize("n,bits", sorted(T2_SIZES))
def test_round_trip(n, bits, n_fec, cols, rng):
    round_trip(n // bits, n_fec, cols, rng)


# short 256-QAM at each tile-height boundary and the largest TI block,
# normal QPSK at its largest N_FEC
@pytest.mark.parametrize(
    "n_cells,n_fec,cols,tile",
    [
        (2025, 102, 5, 16),
        (2025, 103, 5, 8),
        (2025, 204, 5, 8),
        (2025, 205, 5, 4),
        (2025, 275, 5, 4),
        (2700, 206, 5, 4),
        (32400, 17, 5, 16),
        (32400, 17, 1, 16),
        (2025, 275, 1, 16),
    ],
)
def test_round_trip_large(n_cells, n_fec, cols, tile, rng):
    assert n_cells * n_fec <= ti.MAX_TI_CELLS
    layout = round_trip(n_cells, n_fec, cols, rng)
    assert layout.tile == tile


def test_round_trip_in_the_minimum_ti_buffer(rng):
    round_trip(2025, 275, 5, rng, buffer_bytes=2_245_632)


@pytest.mark.parametrize(
    "n_c,tile", [(1, 16), (512, 16), (513, 8), (1024, 8), (1025, 4), (2048, 4)]
)
def test_tile_height(n_c, tile):
    assert ti.tile_height(n_c) == tile
    assert tile * n_c <= 8192


def test_tile_height_above_2048_columns():
    with pytest.raises(ti.TableError):
        ti.tile_height(2049)
    with pytest.raises(ti.TableError):
        ti.Layout(2025, 410, 5)


@pytest.mark.parametrize(
    "n_cells,n_fec,cols,rows,pitch",
    [
        (2025, 275, 5, 408, 22016),
        (2025, 205, 5, 408, 16448),
        (2025, 103, 5, 408, 16512),
        (2025, 102, 5, 416, 32640),
        (32400, 1, 5, 6480, 320),
        (32400, 1, 1, 32400, 64),
        (2025, 1, 1, 2032, 64),
        (2700, 206, 5, 540, 16512),
        (4050, 128, 5, 816, 20480),
    ],
)
def test_size_formula(n_cells, n_fec, cols, rows, pitch):
    layout = ti.Layout(n_cells, n_fec, cols)
    assert layout.rows == rows and layout.pitch == pitch
    assert layout.size_bytes == rows // layout.tile * pitch
    assert layout.padded_cells == rows * cols * n_fec
    assert layout.size_bytes % ti.BURST_BYTES == 0


def test_minimum_ti_buffer():
    size, layout = ti.minimum_ti_buffer()
    assert size == 2_245_632
    assert (layout.n_cells, layout.n_fec, layout.cols) == (2025, 275, 5)
    assert layout.padded_cells == 561_000
    assert layout.n_cells * layout.n_fec == 556_875
    assert all(other.size_bytes <= size for other in ti.legal_layouts())


def test_take_checks():
    ti.check_take(2025, 275, 5, 2_245_632)
    with pytest.raises(ti.TableError, match="padded"):
        ti.check_take(2025, 275, 5, 2_245_632 - 64)
    with pytest.raises(ti.TableError, match="N_c"):
        ti.check_take(2025, 410, 5, 2**24)
    with pytest.raises(ti.TableError, match="columns"):
        ti.check_take(2026, 1, 5, 2**24)
    with pytest.raises(ti.TableError, match="N_d = 11"):
        generators = {n_d: g for n_d, g in ti.TEAM_GENERATORS.items() if n_d != 11}
        ti.check_take(2025, 1, 5, 2**24, generators)
    with pytest.raises(ti.TableError, match="N_FEC"):
        ti.check_take(2025, 0, 5, 2**24)
    with pytest.raises(ti.TableError, match="N_FEC"):
        ti.check_take(2025, 1024, 1, 2**24)
    ti.check_take(5400, 2, 8, 2**24)
    for cols in (9, 10, 12, 15):
        with pytest.raises(ti.TableError, match="COLS"):
            ti.check_take(5400, 2, cols, 2**24)


@pytest.mark.parametrize("n_cells,n_fec", [(2025, 3), (2025, 103), (2025, 205), (8100, 2)])
def test_layout_addresses(n_cells, n_fec, rng):
    layout = ti.Layout(n_cells, n_fec)
    stream = rng.integers(0, 2**32, n_cells * n_fec, dtype=np.int64)
    buffer = ti.TiBuffer(layout)
    buffer.write(stream)
    row, column = np.divmod(np.arange(stream.size), layout.n_c)
    address = layout.address(row, column)
    assert np.array_equal(buffer.memory[address // ti.CELL_BYTES], stream)
    assert np.unique(address).size == stream.size
    assert address.max() < layout.size_bytes


@pytest.mark.parametrize(
    "n_cells,n_fec,cols", [(2025, 102, 5), (2025, 103, 5), (2025, 205, 5), (2025, 206, 5), (8100, 1, 1), (2700, 3, 5)]
)
def test_bursts(n_cells, n_fec, cols):
    layout = ti.Layout(n_cells, n_fec, cols)
    writes = layout.write_bursts()
    assert np.array_equal(writes, np.arange(layout.size_bytes // 64) * 64)
    read = 0
    for r in range(n_fec):
        bursts = layout.read_bursts(r)
        assert np.all(bursts % 64 == 0) and bursts.max() < layout.size_bytes
        assert np.unique(bursts).size == bursts.size
        for band in (0, layout.bands // 2, layout.bands - 1):
            start, end = layout.read_range(r, band)
            assert start >= band * layout.pitch and end <= (band + 1) * layout.pitch
            for column in range(cols * r, cols * r + cols):
                assert start <= layout.address(band * layout.tile, column) < end
        read += bursts.size * 64
    assert layout.traffic() == (writes.size * 64, read)


# bytes a padded cell read for COLS = 5: tiles of 64, 32 and 16 bytes, five
# of them widened to 320, 192 and 128 bytes
@pytest.mark.parametrize("n_fec,tile,per_padded_cell", [(100, 16, 4.0), (150, 8, 4.8), (250, 4, 6.4)])
def test_bytes_per_cell(n_fec, tile, per_padded_cell):
    layout = ti.Layout(2025, n_fec)
    assert layout.tile == tile
    written, read = layout.traffic()
    assert read == pytest.approx(per_padded_cell * layout.padded_cells)
    assert written == layout.size_bytes
    write_rate, read_rate = layout.bytes_per_cell()
    assert read_rate == pytest.approx(per_padded_cell * layout.rows / layout.n_r)


def test_bytes_per_cell_over_legal_blocks():
    rates = {}
    for layout in ti.legal_layouts():
        write_rate, read_rate = layout.bytes_per_cell()
        low_write, high_write, low_read, high_read = rates.get(layout.tile, (99, 0, 99, 0))
        rates[layout.tile] = (
            min(low_write, write_rate),
            max(high_write, write_rate),
            min(low_read, read_rate),
            max(high_read, read_rate),
        )
    # 405 rows pad to 416 at B = 16 and to 408 at B = 8 and 4 (540 and 810
    # rows pad by the same 136/135 at B = 8); at B = 8 an odd N_c adds 32
    # bytes to the pitch, and at B = 4 the pitch rounds 16 x N_c bytes up
    # to 64, worst at N_c = 1,025 and best at 2,700 cells and N_c = 1,030
    pad = 136 / 135
    assert rates[16] == pytest.approx((4.0, 4 * 416 / 405, 4.0, 4 * 416 / 405))
    assert rates[8] == pytest.approx((4 * pad, 4 * pad * 516 / 515, 4.8 * pad, 4.8 * pad))
    assert rates[4] == pytest.approx((4 * 1032 / 1030, 4 * pad * 1028 / 1025, 6.4, 6.4 * pad))
    assert [round(rates[tile][3], 2) for tile in (16, 8, 4)] == [4.11, 4.84, 6.45]
