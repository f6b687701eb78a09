import os

from mgzmodel import replay, vectors

CASE = {
    "seed": 3,
    "codes": {"0": "short_1_2", "32": "short_9_10"},
    "tables": {
        "0": {"modulation": "qpsk", "style": "sequential", "length": "short", "esn0_db": 0.0},
        "33": {"modulation": "16qam", "style": "t2", "length": "short", "esn0_db": 14.0},
    },
    "modcods": {"5": [32, 33]},
    "streams": {"0": {"source": "memory", "cap": 6, "budget": 2}},
    "frames": [
        {"stream": 0, "code": 0, "tables": 0, "esn0_db": -3.0, "replay": [2, 3]},
        {"stream": 0, "code": 32, "tables": 33, "esn0_db": 14.0, "invert": True},
    ],
}


def words_of(path):
    with open(path) as handle:
        return [int(line, 16) for line in handle if not line.startswith("#")]


def test_staged_slots_and_replays(tmp_path):
    vectors.generate(CASE, str(tmp_path), "staged")
    regs = [line.split() for line in open(tmp_path / "regs.txt") if not line.startswith("#")]
    addresses = [int(address, 16) for address, _ in regs]
    # staged slot 32 and set 33 stay out of the script, the MODCOD map names them mod 32
    assert vectors.REG_CODE_HDR + 64 * 0 + 32 in addresses
    assert not any(vectors.REG_CODE_HDR + 64 * 32 <= a < vectors.REG_STREAM for a in addresses)
    assert not any(vectors.REG_TABLES + 256 * 66 <= a < vectors.REG_TABLES + 256 * 68 for a in addresses)
    assert int(dict(regs)["%05x" % (vectors.REG_MODCOD + 4 * 5)], 16) == 0 | (1 << 8) | (1 << 31)
    staged = words_of(tmp_path / "code_32.txt")
    assert staged[1] >> 16 == len(staged) - 8 and staged[1] & 0x3FFF == 0
    assert len(words_of(tmp_path / "tables_33.txt")) == 64
    for count in (2,):
        cut = words_of(tmp_path / ("expect_0_at_%d.txt" % count))
        assert cut == replay.replay(CASE, 0, count)
        assert cut[1] & 0xFF == count and (cut[1] >> 8) & 3 == 2
    assert not os.path.exists(tmp_path / "expect_0_at_3.txt")


DESCRIPTOR_CASE = {
    "seed": 5,
    "codes": {"0": "short_1_2"},
    "tables": {
        "0": {"modulation": "qpsk", "style": "s2", "length": "short", "esn0_db": 6.0},
        "1": {"modulation": "16apsk", "style": "s2", "length": "short", "esn0_db": 12.0},
    },
    "modcods": {"4": [0, 0], "6": [0, 1]},
    "streams": {"0": {"source": "memory"}, "1": {"source": "satellite", "noise_scale": 256}},
    "frames": [
        {"stream": 0, "code": 0, "tables": 0, "modcod": 4, "esn0_db": 6.0, "cell_count": 8099},
        {"stream": 0, "code": 0, "tables": 0, "modcod": 4, "esn0_db": 6.0, "cell_count": 8103},
        {"stream": 0, "code": 0, "tables": 0, "modcod": 9, "esn0_db": 6.0, "code_slot": 5},
        {"stream": 0, "code": 0, "tables": 0, "modcod": 4, "esn0_db": 6.0},
        {"stream": 0, "code": 0, "tables": 1, "modcod": 6, "esn0_db": 12.0, "cell_count": 4049},
        {"stream": 0, "code": 0, "tables": 1, "modcod": 6, "esn0_db": 12.0},
    ],
}


def test_descriptor_errors(tmp_path):
    vectors.generate(DESCRIPTOR_CASE, str(tmp_path), "descriptor")
    listed = [line.split() for line in open(tmp_path / "frames.txt") if not line.startswith("#")]
    # the descriptor's cell count and code slot, and that many cells in the buffer
    assert [int(fields[7]) for fields in listed] == [8099, 8103, 8100, 8100, 4049, 4050]
    assert [int(fields[4]) for fields in listed] == [0, 0, 5, 0, 0, 0]
    assert len(words_of(tmp_path / "cells_1.txt")) == 8103
    assert words_of(tmp_path / "cells_1.txt")[8100:] == words_of(tmp_path / "cells_1.txt")[:3]
    # CELL_COUNT, then CODE_INVALID with the unloaded header's SHORT of 0
    for number, error, short in ((0, 3, 1), (1, 3, 1), (2, 4, 0)):
        record = words_of(tmp_path / ("expect_%d.txt" % number))
        assert record == [number | (short << 19) | ((9 if error == 4 else 4) << 20), (3 << 8) | (error << 16), 0, 0]
    assert (words_of(tmp_path / "expect_3.txt")[1] >> 16) & 0xF == 0
    # a wrong count ends the frame before the check of its unserved table set
    assert (words_of(tmp_path / "expect_4.txt")[1] >> 16) & 0xF == 3
    assert (words_of(tmp_path / "expect_5.txt")[1] >> 16) & 0xF == 1
    summary = open(tmp_path / "summary.txt").read()
    assert "stream 0 frames_out 6 " in summary and "frame_errors 5" in summary


def test_descriptor_errors_memory_only(tmp_path):
    case = dict(DESCRIPTOR_CASE, frames=[{"stream": 1, "code": 0, "tables": 0, "modcod": 4, "cell_count": 10}])
    try:
        vectors.generate(case, str(tmp_path), "satellite")
    except ValueError:
        return
    raise AssertionError("a satellite frame took a descriptor cell count")
