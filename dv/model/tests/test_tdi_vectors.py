import numpy as np
import pytest

from mgzmodel import tdi_vectors as tv
from mgzmodel import timeinterleave as ti

MIN_REGION = 2 * 2245632 // tv.REGION_UNIT


def block(**fields):
    return tv.normalized(dict({"frame": "short", "bits": 8, "n_fec": 275}, **fields))


@pytest.mark.parametrize(
    "fields, region, err",
    [
        ({}, MIN_REGION, tv.ERR_NONE),
        ({}, MIN_REGION - 1, tv.ERR_TABLE),
        ({"code_valid": 0, "bits": 7}, MIN_REGION, tv.ERR_CODE_INVALID),
        ({"bits": 7, "cell_count": 1}, MIN_REGION, tv.ERR_TABLE),
        ({"cell_count": 275 * 2025 + 1}, MIN_REGION, tv.ERR_CELL_COUNT),
        ({"n_fec": 0}, MIN_REGION, tv.ERR_TABLE),
        ({"bits": 12, "n_fec": 1024}, MIN_REGION, tv.ERR_CELL_COUNT),
        ({"cols": 0}, MIN_REGION, tv.ERR_TABLE),
        ({"frame": "normal", "n_fec": 2, "cols": 7}, MIN_REGION, tv.ERR_TABLE),
        ({"bits": 12, "n_fec": 410}, 10 * MIN_REGION, tv.ERR_TABLE),
        ({"gen_valid": 0x1E}, MIN_REGION, tv.ERR_TABLE),
        ({"bits": 3, "n_fec": 2, "cols": 8}, MIN_REGION, tv.ERR_NONE),
        ({"bits": 3, "n_fec": 2, "cols": 9}, MIN_REGION, tv.ERR_TABLE),
        ({"bits": 3, "n_fec": 2, "cols": 15}, MIN_REGION, tv.ERR_TABLE),
    ],
)
def test_take_checks_in_order(fields, region, err):
    assert tv.take_error(block(**fields), region) == err


def test_count_field_keeps_its_low_bits():
    # 1024 x 1350 cells do not fit the count field, so no count can match
    assert block(bits=12, n_fec=1024)["cell_count"] == (1024 * 1350) % (1 << tv.COUNT_BITS)


def test_case_file_round_trip(tmp_path):
    case = {
        "name": "small",
        "blocks": [
            {"frame": "short", "bits": 8, "n_fec": 3, "inject": {"read_error": [1, 2]}},
            {"stream": 1, "frame": "short", "bits": 6, "n_fec": 2, "cols": 3, "admit": "sample"},
            {"frame": "short", "bits": 8, "n_fec": 2, "code_valid": 0},
        ],
    }
    path = str(tmp_path / "small.txt")
    tv.write_case(path, case, seed=3)
    words = open(path).read().split()
    blocks = [i for i, word in enumerate(words) if word == "block"]
    assert len(blocks) == 3 and words[-1] == "done"
    fields = dict(word.split("=") for word in words[blocks[0] + 1 : words.index("cells", blocks[0])])
    layout = ti.Layout(2025, 3, 5)
    assert (int(fields["written"]), int(fields["read"])) == layout.traffic()
    assert int(fields["inject"]) == tv.INJECT_READ
    assert int(fields["inject_arg"]) % ti.BURST_BYTES == 0
    count = int(words[words.index("cells", blocks[0]) + 1])
    start = words.index("cells", blocks[0]) + 2
    sent = np.array([int(word, 16) for word in words[start : start + count]])
    fec = start + count
    assert words[fec : fec + 5] == ["fec", "0", "0", "1", "0"]
    first = np.array([int(word, 16) for word in words[fec + 5 : fec + 5 + 2025]])
    blocks_back, _ = ti.receive(sent, 2025, 3)
    assert np.array_equal(blocks_back[0], first)
    assert words[fec + 5 + 2025 : fec + 5 + 2025 + 5][:3] == ["fec", "1", str(tv.ERR_DDR_READ)]
    refused = dict(word.split("=") for word in words[blocks[2] + 1 : words.index("cells", blocks[2])])
    assert int(refused["err"]) == tv.ERR_CODE_INVALID and int(refused["frames"]) == 2


def record_fields(words, start):
    return dict(word.split("=") for word in words[start + 1 : words.index("cells", start)])


@pytest.mark.parametrize(
    "fields, beats, bands",
    [
        # 1,350 cells in one column: 85 bands, the last of 6 rows
        ({"bits": 12, "n_fec": 1, "cols": 1}, 337, 84),
        ({"bits": 12, "n_fec": 1, "cols": 1}, 336, 84),
        ({"bits": 12, "n_fec": 1, "cols": 1}, 290, 72),
        ({"bits": 8, "n_fec": 3, "cols": 5}, 1518, 25),
        ({"bits": 12, "n_fec": 2, "cols": 1}, 674, 84),
    ],
)
def test_short_copy_record(tmp_path, fields, beats, bands):
    block = dict({"frame": "short", "inject": {"copy_beats": beats}}, **fields)
    case = {"name": "short", "blocks": [block]}
    path = str(tmp_path / "short.txt")
    tv.write_case(path, case, seed=3)
    words = open(path).read().split()
    record = record_fields(words, words.index("block"))
    layout = ti.Layout(16200 // fields["bits"], fields["n_fec"], fields["cols"])
    assert int(record["inject"]) == tv.INJECT_SHORT and int(record["inject_arg"]) == beats
    assert int(record["written"]) == layout.size_bytes
    assert int(record["written_max"]) == bands * layout.pitch
    errors = [int(words[i + 2]) for i, word in enumerate(words) if word == "fec"]
    assert errors == [tv.ERR_CELL_READ] * fields["n_fec"]


@pytest.mark.parametrize("beats", [0, 338])
def test_short_copy_must_be_short(tmp_path, beats):
    block = {"frame": "short", "bits": 12, "n_fec": 1, "cols": 1, "inject": {"copy_beats": beats}}
    case = {"name": "short", "blocks": [block]}
    with pytest.raises(ValueError):
        tv.write_case(str(tmp_path / "short.txt"), case, seed=3)
