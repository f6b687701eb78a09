import json
import os

import numpy as np

from mgzmodel import bitdi, channel, demap, encode, frame, ldpc, vectors

HERE = os.path.dirname(os.path.abspath(__file__))
CASES = os.path.join(HERE, "..", "..", "tests", "cases")


def make_frame(code, bch, rng, esn0, **fields):
    data, codeword = encode.random_frame(code, rng, bch)
    ts = demap.table_set("qpsk", "qpsk", 0, code.n, "s2")
    sigma = channel.sigma_for(ts, esn0)
    ts.shift = demap.choose_shift(ts, sigma)
    i, q, csi = channel.transmit(ts, bitdi.interleave(ts, code.n, code.k, codeword), sigma, rng)
    item = frame.Frame(stream=3, index=77, code=code, tables=ts, cells=channel.cell_words(i, q, csi), noise_scale=demap.noise_setting(ts, sigma), modcod=9, **fields)
    return item, data, codeword


def test_decoded_record(code_by_name, bch_by_name, rng):
    code = code_by_name("short_1_2")
    item, data, _ = make_frame(code, bch_by_name("short_1_2"), rng, 6.0)
    outcome = frame.run(item, bch_by_name("short_1_2"))
    assert outcome.stop == ldpc.STOP_CONVERGED
    assert np.array_equal(outcome.payload, data)
    words = frame.record_words(item, outcome)
    assert words[0] == 77 | (3 << 16) | (1 << 19) | (9 << 20)
    assert words[1] == outcome.iterations | (outcome.corrections << 10)
    assert words[2] == code.k_bch and words[3] == 0
    assert len(words) % 4 == 0
    payload = np.array(words[4:], dtype="<u4").view(np.uint8)
    bits = np.unpackbits(payload)
    assert np.array_equal(bits[: code.k_bch], data)
    assert not bits[code.k_bch :].any()
    # written up to the beat that holds the last payload bit
    assert 16 + len(payload) == -(-(16 + -(-code.k_bch // 8)) // 16) * 16


def test_bypass_and_error_records(code_by_name, bch_by_name, rng):
    code = code_by_name("short_1_2")
    item, _, _ = make_frame(code, bch_by_name("short_1_2"), rng, 3.0, bypass=True, lane=frame.LANE_SAT)
    outcome = frame.run(item, bch_by_name("short_1_2"))
    words = frame.record_words(item, outcome)
    assert (words[0] >> 27) & 1 and (words[0] >> 28) & 1
    assert words[1] == ldpc.STOP_NONE << 8
    assert words[2] == code.n
    bits = np.unpackbits(np.array(words[4:], dtype="<u4").view(np.uint8))[: code.n]
    assert np.array_equal(bits, (outcome.llr < 0).astype(np.uint8))

    short = frame.Frame(stream=1, index=2, code=code, tables=item.tables, cells=item.cells[:-1], noise_scale=1)
    words = frame.record_words(short, frame.run(short))
    assert words[1] == (ldpc.STOP_NONE << 8) | (frame.ERR_CELL_COUNT << 16)
    assert words[2] == 0 and len(words) == 4


def test_generated_case(tmp_path):
    with open(os.path.join(CASES, "sat2.json")) as handle:
        case = json.load(handle)
    summary = vectors.generate(case, str(tmp_path), "sat2")
    assert len([x for x in summary if x.startswith("frame ")]) == 3
    assert summary[-1].startswith("total frames 3 iterations ")
    lines = [x for x in open(tmp_path / "frames.txt").read().splitlines() if not x.startswith("#")]
    assert len(lines) == 3
    for n, line in enumerate(lines):
        stream, lane, index, modcod, slot, table, noise, cells = map(int, line.split())
        assert (stream, lane, index) == (1, 1, n)
        cell_lines = [x for x in open(tmp_path / ("cells_%d.txt" % n)).read().splitlines() if not x.startswith("#")]
        assert len(cell_lines) == cells
        record = [int(x, 16) for x in open(tmp_path / ("expect_%d.txt" % n)).read().splitlines() if not x.startswith("#")]
        assert len(record) % 4 == 0
        assert record[0] & 0xFFFF == index and (record[0] >> 16) & 7 == stream
    for line in open(tmp_path / "regs.txt").read().splitlines():
        if not line.startswith("#"):
            address, data = line.split()
            assert int(address, 16) < 1 << 20 and int(data, 16) < 1 << 32


def test_unserved_table_set_record(code_by_name, bch_by_name, rng):
    # 16APSK in DVB-S2 style on short rate 1/2 puts parity in three columns
    code = code_by_name("short_1_2")
    ts = demap.table_set("16apsk_s2", "16apsk", 4, code.n, "s2")
    cells = channel.cell_words(np.zeros(code.n // 4, dtype=np.int64), np.zeros(code.n // 4, dtype=np.int64), 255)
    item = frame.Frame(stream=2, index=5, code=code, tables=ts, cells=cells, noise_scale=300, modcod=12, lane=frame.LANE_SAT)
    outcome = frame.run(item, bch_by_name("short_1_2"))
    assert outcome.error == frame.ERR_TABLE
    words = frame.record_words(item, outcome)
    assert words == [5 | (2 << 16) | (1 << 19) | (12 << 20) | (1 << 28), (ldpc.STOP_NONE << 8) | (frame.ERR_TABLE << 16), 0, 0]


def test_stream_counters(code_by_name, bch_by_name, rng):
    code = code_by_name("short_1_2")
    bch = bch_by_name("short_1_2")
    easy, _, _ = make_frame(code, bch, rng, 6.0)
    hard, _, _ = make_frame(code, bch, rng, -1.0, cap=3)
    bypass, _, _ = make_frame(code, bch, rng, 6.0, bypass=True)
    broken = frame.Frame(stream=3, index=80, code=code, tables=easy.tables, cells=easy.cells[:-1], noise_scale=1)
    outcomes = [frame.run(item, bch) for item in (easy, hard, bypass, broken)]
    assert outcomes[0].stop == ldpc.STOP_CONVERGED and outcomes[1].stop == ldpc.STOP_CAP
    records = [frame.record_words(item, outcome) for item, outcome in zip((easy, hard, bypass, broken), outcomes)]
    totals = frame.stream_counters(records)
    assert totals["FRAMES_OUT"] == 4
    assert totals["ITERATIONS"] == outcomes[0].iterations + 3
    # cap and budget stops only; bypass and error records carry STOP 3
    assert totals["NONCONVERGED"] == 1
    assert totals["FRAME_ERRORS"] == 1
    assert frame.counter_steps([0, (5 << 0) | (ldpc.STOP_NONE << 8) | (frame.ERR_TABLE << 16), 0, 0])["ITERATIONS"] == 0
    assert frame.counter_steps([0, ldpc.STOP_BUDGET << 8, 0, 0])["NONCONVERGED"] == 1
