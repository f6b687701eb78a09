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
