import os

import numpy as np

from mgzmodel import bitdi, channel, codes, demap, frame, replay, vectors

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


def test_invalid_header_with_wrong_count(tmp_path):
    # an invalid header wins over a wrong cell count, short or long
    case = dict(
        DESCRIPTOR_CASE,
        frames=[
            {"stream": 0, "code": 0, "tables": 0, "modcod": 9, "esn0_db": 6.0, "code_slot": 5, "cell_count": 8099},
            {"stream": 0, "code": 0, "tables": 0, "modcod": 9, "esn0_db": 6.0, "code_slot": 6, "cell_count": 8103},
            {"stream": 0, "code": 0, "tables": 0, "modcod": 4, "esn0_db": 6.0},
        ],
    )
    vectors.generate(case, str(tmp_path), "invalid")
    listed = [line.split() for line in open(tmp_path / "frames.txt") if not line.startswith("#")]
    assert [int(fields[7]) for fields in listed] == [8099, 8103, 8100]
    assert [int(fields[4]) for fields in listed] == [5, 6, 0]
    for number in (0, 1):
        record = words_of(tmp_path / ("expect_%d.txt" % number))
        assert record == [number | (9 << 20), (3 << 8) | (4 << 16), 0, 0]
    assert (words_of(tmp_path / "expect_2.txt")[1] >> 16) & 0xF == 0


SAT_CASE = {
    "seed": 7,
    "codes": {"0": "short_9_10"},
    "tables": {"0": {"modulation": "8psk", "style": "s2", "length": "short", "esn0_db": 12.0}},
    "modcods": {"20": [0, 0], "21": [9, 0]},
    "streams": {"1": {"source": "satellite"}},
    "frames": [
        {"stream": 1, "code": 0, "tables": 0, "modcod": 20, "esn0_db": 12.0},
        {"stream": 1, "code": 0, "tables": 0, "modcod": 21, "esn0_db": 12.0},
        {"stream": 1, "code": 0, "tables": 0, "modcod": 22, "esn0_db": 12.0},
        {"stream": 1, "code": 0, "tables": 0, "modcod": 20, "esn0_db": 12.0},
    ],
}


def test_satellite_unmapped(tmp_path):
    vectors.generate(SAT_CASE, str(tmp_path), "unmapped")
    regs = dict(line.split() for line in open(tmp_path / "regs.txt") if not line.startswith("#"))
    # the entry is valid and names slot 9, whose header is never written
    assert int(regs["%05x" % (vectors.REG_MODCOD + 4 * 21)], 16) == 9 | (1 << 31)
    assert not any(vectors.REG_CODE_HDR + 64 * 9 <= int(a, 16) < vectors.REG_CODE_HDR + 64 * 10 for a in regs)
    drops = [[int(v) for v in line.split()] for line in open(tmp_path / "drops.txt") if not line.startswith("#")]
    # a valid entry with an invalid header and a missing entry, both UNMAPPED,
    # each spending its index
    assert drops == [[1, 1, 1, 21, 9, 0, vectors.DROP_UNMAPPED], [2, 1, 2, 22, 0, 0, vectors.DROP_UNMAPPED]]
    listed = [line.split() for line in open(tmp_path / "frames.txt") if not line.startswith("#")]
    assert [int(fields[2]) for fields in listed] == [0, 1, 2, 3]
    summary = open(tmp_path / "summary.txt").read()
    assert "stream 1 frames_out 2 " in summary
    assert "frame 1 stream 1 index 1 modcod 21: dropped, cause 2" in summary


def test_satellite_table_set_unloaded(tmp_path):
    # a table set that is never written has BITS 0
    case = dict(SAT_CASE, frames=SAT_CASE["frames"][:1], modcods={"20": [0, 3]})
    vectors.generate(case, str(tmp_path), "tables")
    drops = [line.split() for line in open(tmp_path / "drops.txt") if not line.startswith("#")]
    assert drops == [["0", "1", "0", "20", "0", "3", str(vectors.DROP_UNMAPPED)]]


ROTATED_CASE = {
    "seed": 9,
    "codes": {"0": "short_1_2"},
    "tables": {
        "0": {"class": "rotated", "modulation": "16qam", "style": "t2", "length": "short", "esn0_db": 60.0},
        "1": {"class": "rotated", "bits": 8, "basis": [136, 0, 0, -136], "style": "t2", "length": "short", "esn0_db": 30.0},
        "2": {"class": "rotated", "bits": 8, "basis": [136, 0, 0, -137], "style": "t2", "length": "short", "esn0_db": 30.0},
    },
    "modcods": {"3": [0, 0]},
    "streams": {"0": {"source": "memory"}, "1": {"source": "satellite"}},
    "frames": [
        {"stream": 0, "code": 0, "tables": 0, "esn0_db": 60.0, "csi": [255, 9, 120], "csi_at": [[0, 0], [-1, 200]]},
        {"stream": 0, "code": 0, "tables": 0, "esn0_db": 60.0, "bypass": True, "erase": [0, -1]},
        {"stream": 0, "code": 0, "tables": 1, "esn0_db": 30.0},
        {"stream": 0, "code": 0, "tables": 2, "esn0_db": 30.0},
        {"stream": 0, "code": 0, "tables": 2, "esn0_db": 30.0, "cell_count": 2024},
        {"stream": 1, "code": 0, "tables": 0, "modcod": 3, "esn0_db": 60.0},
    ],
}


def test_rotated_frames(tmp_path):
    vectors.generate(ROTATED_CASE, str(tmp_path), "rotated")
    tables = words_of(tmp_path / "tables_0.txt")
    assert tables[0] & 3 == 2 and (tables[0] >> 4) & 0xF == 4
    assert tables[4] == 490 | ((-148 & 0xFFF) << 12) and tables[5] == 148 | (490 << 12)
    records = [words_of(tmp_path / ("expect_%d.txt" % n)) for n in range(6)]
    # clean frames converge, the bound takes 15 * 136 and refuses
    # 15 * 137 on the Q axis, a wrong count wins over the bound and a
    # satellite frame ends with TABLE
    assert [(r[1] >> 16) & 0xF for r in records] == [0, 0, 0, 1, 3, 1]
    assert (records[0][1] >> 8) & 3 == 0 and (records[2][1] >> 8) & 3 == 0
    summary = [line for line in open(tmp_path / "summary.txt") if not line.startswith("#")]
    assert summary[0].endswith("payload errors 0\n") and summary[2].endswith("payload errors 0\n")
    # cells as sent: the weight list, its overrides and the erased cells
    first = channel.unpack_cells(words_of(tmp_path / "cells_0.txt"))
    assert first[2][:4].tolist() == [0, 9, 120, 255] and first[2][-1] == 200
    second = channel.unpack_cells(words_of(tmp_path / "cells_1.txt"))
    assert all(values[0] == 0 and values[-1] == 0 for values in second)
    # the channel LLRs come from the cells paired as the memory lane pairs them
    code = codes.get_code("short_1_2")
    ts = vectors.make_tables(ROTATED_CASE["tables"]["0"])
    i, q, csi = second
    listed = [line.split() for line in open(tmp_path / "frames.txt") if not line.startswith("#")]
    noise_scale = int(listed[1][6])
    cell_llr = demap.demap(ts, i, np.roll(q, -1), csi, noise_scale, np.roll(csi, -1))
    llr = [int(v, 16) for v in open(tmp_path / "llr_1.txt") if not v.startswith("#")]
    assert (np.array(llr) == (bitdi.deinterleave(ts, code.n, code.k, cell_llr).astype(np.int64) & 0xFF)).all()
    # the first point keeps its bits through Q alone, the last but one
    # through I alone, and the last one has lost both components
    assert cell_llr[0].all() and cell_llr[-2].all() and not cell_llr[-1].any()
    hard = (bitdi.deinterleave(ts, code.n, code.k, cell_llr) < 0).astype(np.uint8)
    assert records[1][2] == code.n and records[1][4:] == frame.payload_words(hard)


def test_descriptor_list_fault(tmp_path):
    # a list whose first entry names group 45 of 45 is loaded as it stands and
    # ends its frames with TABLE; the same code intact decodes
    case = {
        "seed": 9,
        "codes": {"0": {"name": "short_1_2", "group_at": {"0": 45}}, "1": "short_1_2"},
        "tables": {"0": {"modulation": "qpsk", "style": "sequential", "length": "short", "esn0_db": 8.0}},
        "streams": {"0": {"source": "memory", "cap": 10, "budget": 10}},
        "frames": [
            {"stream": 0, "code": 0, "tables": 0, "modcod": 3, "esn0_db": 8.0},
            {"stream": 0, "code": 1, "tables": 0, "modcod": 3, "esn0_db": 8.0},
        ],
    }
    vectors.generate(case, str(tmp_path), "fault")
    regs = dict(line.split() for line in open(tmp_path / "regs.txt") if not line.startswith("#"))
    assert int(regs["%05x" % vectors.REG_DESC], 16) & 0xFF == 45
    assert words_of(tmp_path / "expect_0.txt") == [0 | (1 << 19) | (3 << 20), (3 << 8) | (1 << 16), 0, 0]
    decoded = words_of(tmp_path / "expect_1.txt")
    assert (decoded[1] >> 16) & 0xF == 0 and (decoded[1] >> 8) & 3 == 0
    assert len(words_of(tmp_path / "cells_0.txt")) == 8100
