import numpy as np
import pytest

from mgzmodel import codes, encode, paritycheck

NORMAL_K = [16200, 21600, 25920, 32400, 38880, 43200, 48600, 51840, 54000, 57600, 58320]
SHORT_K = [3240, 5400, 6480, 7200, 9720, 10800, 11880, 12600, 13320, 14400, 14760]


@pytest.mark.parametrize("name", codes.all_code_names())
def test_code_rules(name):
    code = codes.get_code(name)
    codes.check_code(code)
    assert code.n == (codes.N_SHORT if code.is_short else codes.N_NORMAL)
    assert code.layers == code.q
    assert code.layer_degrees().max() <= codes.MAX_LAYER_DEGREE
    assert code.circulants <= codes.MAX_CIRCULANTS
    # every group is present, every parity group twice
    touches = codes.group_touches(code)
    assert sorted(touches) == list(range(code.groups))
    for g in range(code.k_groups, code.groups):
        assert sum(count for _, count in touches[g]) == 2
    assert code.staircase.sum() == 1
    assert code.k_bch == code.k - code.m * code.t


def test_rates_and_lengths():
    normal = [codes.get_code("normal_" + r.replace("/", "_")).k for r in codes.NORMAL_CODES]
    short = [codes.get_code("short_" + r.replace("/", "_")).k for r in codes.SHORT_CODES]
    assert normal == NORMAL_K
    assert short == SHORT_K


@pytest.mark.parametrize("name", codes.all_code_names())
def test_hazard_bound(name):
    code = codes.get_code(name)
    ratio, group = codes.hazard_bound(code)
    assert ratio <= codes.HAZARD_LIMIT, "group %d needs %.3f of an iteration" % (group, ratio)


@pytest.mark.parametrize("quarters", [1, 4])
@pytest.mark.parametrize("name", codes.all_code_names())
def test_predicted_hazard_share(name, quarters):
    assert codes.hazard_share(codes.get_code(name), quarters) <= 0.08


def layered_code(layers):
    """A code of single circulants at shift 0, one list of groups a layer."""
    group = [g for layer in layers for g in layer]
    last = [i == len(layer) - 1 for layer in layers for i in range(len(layer))]
    return codes.Code(
        name="schedule",
        rate="x",
        n=360 * (max(group) + 1),
        k=0,
        is_short=True,
        group=np.array(group),
        shift=np.zeros(len(group), dtype=int),
        last=np.array(last),
        staircase=np.zeros(len(group), dtype=bool),
        repeat=np.zeros(len(group), dtype=bool),
        t=0,
        m=14,
    )


def test_schedule_window_passes_the_conflict():
    # group 1 ends layer 0 and opens layer 1; group 2 goes first from the
    # window and group 1 waits for its write at t_last + 13, 13 stalls in
    # each layer of the steady state
    code = layered_code([[0, 1], [1, 2]])
    assert codes.simulate_schedule(code) == (30, 26)


def test_schedule_write_run_follows_the_previous_run():
    # layer 1 (group 8) issues right behind the eight writes of layer 0, so
    # its write run starts after them, not at t_last + 13, and layer 2 waits
    # for it; worked by hand for both builds
    code = layered_code([list(range(8)), [8], [8]])
    assert codes.simulate_schedule(code) == (30, 20)
    assert codes.simulate_schedule(code, quarters=4) == (81, 41)


def test_layer_writes_run_rule():
    assert codes.layer_writes([4, 5, 6], 10, 0) == ([23, 24, 25], 25)
    assert codes.layer_writes([4, 5, 6], 10, 30) == ([31, 32, 33], 33)
    assert codes.layer_writes([4, 5], 10, 0, quarters=4) == ([26, 30], 30)


def test_short_codes_have_repeats():
    code = codes.get_code("short_1_2")
    runs = [count for touches in codes.group_touches(code).values() for _, count in touches]
    assert 2 in runs and 3 in runs
    assert code.repeat.any()


def test_descriptor_packing():
    code = codes.get_code("short_1_2")
    words = code.descriptor_words()
    assert np.array_equal(words & 0xFF, code.group)
    assert np.array_equal((words >> 8) & 0x1FF, code.shift)
    assert np.array_equal(((words >> 17) & 1).astype(bool), code.last)
    assert np.array_equal(((words >> 18) & 1).astype(bool), code.staircase)
    assert np.array_equal(((words >> 19) & 1).astype(bool), code.repeat)


def test_checker_refuses_non_adjacent_repeat():
    code = codes.get_code("short_8_9")
    broken = codes.Code(**{**code.__dict__})
    broken.group = code.group.copy()
    s = code.layer_slices()[0]
    broken.group[s.start + 2] = broken.group[s.start]
    broken.repeat = code.repeat.copy()
    broken.repeat[s.start + 2] = False
    with pytest.raises(ValueError):
        codes.check_code(broken)


def listed_spec(code, natural=False):
    """A team code written out as a case's descriptor list."""
    layers = [
        [[int(code.group[i]), int(code.shift[i])] + ([1] if code.staircase[i] else []) for i in range(s.start, s.stop)]
        for s in code.layer_slices()
    ]
    rows = [int(r) for r in code.row_of_layer]
    if natural:
        layers = [layers[rows.index(r)] for r in range(len(rows))]
        rows = list(range(len(rows)))
    return {"name": "listed", "length": "short", "k_groups": code.k_groups, "t": code.t, "layers": layers, "rows": rows}


def test_listed_code_matches_its_source():
    code = codes.get_code("short_8_9")
    listed = codes.listed_code(dict(listed_spec(code), ms_mode=code.ms_mode, ms_param=code.ms_param))
    assert np.array_equal(listed.descriptor_words(), code.descriptor_words())
    assert np.array_equal(listed.row_of_layer, code.row_of_layer)
    assert (listed.k, listed.k_bch, listed.layers) == (code.k, code.k_bch, code.layers)


def test_listed_code_in_natural_order_sends_codewords():
    spec = listed_spec(codes.get_code("short_1_2"), natural=True)
    del spec["rows"]
    listed = codes.listed_code(spec)
    rng = np.random.default_rng(4)
    _, codeword = encode.random_frame(listed, rng)
    assert paritycheck.holds(paritycheck.descriptors_of(listed), codeword)


def test_listed_code_refuses_a_broken_staircase():
    spec = listed_spec(codes.get_code("short_1_2"))
    layer = spec["layers"][1]
    parity = next(i for i, entry in enumerate(layer) if entry[0] >= spec["k_groups"])
    layer[parity] = [layer[parity][0], 5]
    with pytest.raises(ValueError):
        codes.listed_code(spec)


def test_descriptor_faults():
    code = codes.get_code("short_1_2")
    assert codes.descriptor_fault(code) == ""
    assert codes.descriptor_fault(code.with_groups({0: 45})) == "group at or above N / 360"
    wide = code.with_groups({})
    wide.shift = code.shift.copy()
    wide.shift[3] = 360
    assert codes.descriptor_fault(wide) == "shift above 359"
    # five occurrences of one group in a layer, as one run of repeats
    s = code.layer_slices()[0]
    heavy = code.with_groups({s.start + i: int(code.group[s.start]) for i in range(5)})
    heavy.repeat = code.repeat.copy()
    heavy.repeat[s.start + 1 : s.start + 5] = True
    assert codes.descriptor_fault(heavy) == "a group more than four times in a layer"
    broken = code.with_groups({0: 45})
    assert broken.source is code and broken.fault
